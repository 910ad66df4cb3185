Formal proofs
=============

We prove with SymbiYosys the properties that random simulation is least
likely to break: ordering, nothing lost or duplicated, credit and buffer
limits, exclusive choices and bounded waits. Each proof has a harness in
``formal/`` (``<unit>_fv.sv``) that instantiates the unit, models its
neighbours by their contracts with assumptions, and states the properties as
immediate assertions. ``make -C formal`` runs every task of every ``.sby`` file
in ``build/formal`` (``BUILD_DIR`` moves it), two at a time, and prints one line
per task. A task that fails, finds no answer or runs out of time is a failure,
and the make exits non-zero. ``FORMAL_TASKS`` picks tasks by name
(``make -C formal FORMAL_TASKS="hyl_fifo@depth1 hyl_rr_arb@n4"``), and a name
that is not a task of any ``.sby`` file stops the make. ``make -C formal
quick`` runs the subset given under Results.

How the proofs are built
------------------------

Reset is forced in the first cycle and can be asked for again at any cycle,
so every property also holds across a reset in mid-traffic. Registers that
are not reset start from any value.

Data is followed in two ways. The FIFO and the ingress queue follow one
tracked word, picked by the environment at any write: the harness counts the
words ahead of it and checks the word when that count runs out. The fabric
and the I/O read path have the sender number its messages in a field that
the unit does not read (txid or entry upstream, ARID[4:0] on the I/O read
port). Three or five bits are enough because fewer messages than that are
ever in flight, so any loss, copy or swap shows up as a wrong number.

Most proofs are unbounded. The small ones go to ``abc pdr``. The larger ones
use k-induction (``smtbmc`` with bitwuzla, k = 1) together with helper
invariants, named ``h_*``, that tie the harness's own bookkeeping to the
unit's registers (for example, the credits an agent holds, its queued flits
and the credits owed to it always add up to the queue depth). The helpers are
assertions like the others, so they are proved and not assumed. A ``*_cover``
task shows that the interesting cases are reached, for example a tracked flit
delivered behind another one, or the memory read limit reached.

Sizes
-----

The fabric, the match and the I/O read path are fixed by the shared
definitions (nine agents, eight slices, 16 read slots), so they are proved at
full width. Queue depths and pool sizes that are parameters are proved at the
sizes below.

==================  ===============================================================
Unit                Sizes proved
==================  ===============================================================
hyl_fifo            DEPTH 1, 2, 3, 4 and 8, WIDTH 4
hyl_rr_arb          N 4, 9 and 16
hyl_fabric_ingress  DEPTH 2 and 4, WIDTH 4
hyl_fabric          every upstream class at a queue depth of 2
hyl_fabric_match    CREDIT_W 6, LATENCY 2, destinations of 4 data credits (8 for
                    progress)
hyl_mem_handler     8 writeback entries, 24 pending writes, 28 reads (4 in the
                    cover task)
hyl_io_order        4 entries with 2-bit IDs, 8 entries with 3-bit IDs
hyl_io_bursts       4 bursts, 8-bit IDs
hyl_io_read         as built
hyl_snoop_filter    SET_W 3 and 4, 12 ways
==================  ===============================================================

The fabric ships with every ingress queue two deep. The ingress queue itself
is proved at depths 2 and 4, and the fabric proof adds the routing, the
slice arbiters and the slice input registers at depth 2, where each class
decides within three minutes. In the fabric proof the tracked flit is
compared on its low 64 bits, which is the whole flit except for data beats.
The fabric treats a flit as an opaque vector, so the other bits take the same
path.

Properties
----------

The simulation twin of a property is a concurrent assertion in a bound
checker under ``dv/checkers/``. Where the unit's own checker already held
it, it is named below, and the others are in the ``*_fv_chk.sv`` checkers.
Every checker named here is in the top-level testbench's file list, so its
assertions run in every top-level test of both builds (the snoop filter's in
the non-inclusive build, which is the only one that has a filter). A bound
checker watches every instance of its unit, all the FIFOs and arbiters
included. As the table shows, the match's per-destination depths have only a
weaker twin. The ``a_tracked_inside`` assertions of the FIFO and ingress
harnesses and all ``h_*`` helpers are about the harness's own bookkeeping
and have no meaning in simulation.

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Unit
     - Property
     - Harness assertion
     - Simulation twin
   * - hyl_fifo
     - Words leave in the order they came, none lost or doubled
     - ``a_order``, ``a_valid``
     - ``hyl_fifo_fv_chk.a_data_order``, ``a_no_drop``
   * - hyl_fifo
     - count, m_valid and s_ready follow the occupancy
     - ``a_count``, ``a_ready``
     - ``hyl_fifo_chk.a_count_step``, ``a_ready_matches_count``,
       ``a_valid_matches_count``
   * - hyl_rr_arb
     - Grant one-hot, only to requesters, never idle with a request
     - ``a_grant_*``
     - ``hyl_rr_arb_chk.a_grant_*``
   * - hyl_rr_arb
     - A requester that stays up has its grant taken before N - 1 grants to
       others are taken
     - ``a_bounded_wait``
     - ``hyl_rr_arb_fv_chk.a_taken_within_n`` for arbiters whose pointer
       moves with the grant, ``hyl_rr_arb_chk.a_deferred_passed_once`` for
       those whose pointer moves a cycle later (no proof covers these)
   * - hyl_fabric_ingress
     - The agent's credits plus its queued flits never exceed the depth, no
       credit before init, every owed credit goes back at once
     - ``a_credits_within_depth``, ``a_credit_*``
     - ``hyl_fabric_ingress_fv_chk.a_credits_within_depth``,
       ``a_credit_returned``, ``hyl_fabric_ingress_chk.a_no_credit_before_init``
   * - hyl_fabric_ingress
     - No flit dropped, flits reach the head whole and in order
     - ``a_no_drop``, ``a_order``
     - ``hyl_fabric_ingress_fv_chk.a_no_drop``, ``a_order``
   * - hyl_fabric
     - Per class, every flit from an agent reaches its slice once, unchanged
       and in order, and only agents deliver
     - ``a_order``, ``a_nothing_invented``, ``a_flit_intact``, ``a_known_source``
     - ``hyl_fabric_fv_chk.a_delivered_in_order``
   * - hyl_fabric
     - At most depth + 1 flits of one agent and class are on their way to
       one slice
     - ``a_outstanding_bound``
     - ``hyl_fabric_fv_chk.a_in_flight_bound``
   * - hyl_fabric
     - No class waits on another: a free slice input takes a waiting head of
       its class in the next cycle, whatever the other classes do
     - ``a_advance``
     - ``hyl_fabric_chk.a_no_cross_class_blocking``
   * - hyl_fabric
     - Agents never hold more credits than the queue depth
     - ``a_credits_within_depth``
     - ``hyl_fabric_chk.a_up_credit_within_depth``
   * - hyl_fabric_match
     - A destination is matched to at most one slice at a time and never
       without two data credits, and gets exactly the two beats the slice
       sent, from that slice only
     - ``a_one_slice``, ``a_two_credits``, ``a_beat_*``
     - ``hyl_fabric_chk.a_grant_onehot``, ``a_two_beats``, ``a_no_extra_beat``,
       ``hyl_fabric_fv_chk.a_two_credits``, ``a_beat_intact``
   * - hyl_fabric_match
     - A destination's credits and its buffer stay within its depth
     - ``a_credits_in_range``, ``a_buffer_in_range``
     - ``hyl_fabric_chk.a_ddat_credit_range`` (between 0 and 63 only),
       ``hyl_io_bridge_chk.a_ddat_credit`` (the bridge's depth)
   * - hyl_fabric_match
     - A match follows a request and names a real destination
     - ``a_requested``, ``a_known_dest``
     - ``hyl_fabric_chk.a_go_requested``, ``a_go_agent_valid``
   * - hyl_fabric_match
     - No pair is granted from a request that the go of the same slice and
       destination has just emptied
     - ``a_not_stale``
     - ``hyl_fabric_chk.a_no_stale_go``, ``a_no_stale_grant``
   * - hyl_fabric_match
     - A slice that keeps asking for a destination gets its go within
       2 x 9 + 2 cycles of its first request, while the destination has two
       data credits whenever it is free
     - ``a_matched_in_time``
     - ``hyl_fabric_fv_chk.a_matched_in_time``, and
       ``hyl_fabric_bridge_fv_chk.a_bridge_keeps_credits`` for the condition
       at the bridge
   * - hyl_mem_handler
     - A read is neither offered nor issued for a line with a write buffered
       or pending
     - ``a_read_*_after_write``
     - ``hyl_mem_handler_chk.a_no_read_of_written_line``,
       ``hyl_mem_handler_fv_chk.a_read_issued_after_write``
   * - hyl_mem_handler
     - The fence reports done only while it runs and after every write that
       was sent or pending after its start has its response
     - ``a_fence_done_*``
     - ``hyl_mem_handler_fv_chk.a_fence_done_running``,
       ``a_fence_done_drained``
   * - hyl_mem_handler
     - A second write of a line waits for the first one's response, writes
       leave in send order with a free pending index
     - ``a_write_*``
     - ``hyl_mem_handler_chk.a_no_second_write``, ``a_write_in_order``,
       ``a_write_index``
   * - hyl_mem_handler
     - At most 28 reads outstanding, at the tracker and at the port
     - ``a_reads_within_limit``, ``a_issued_within_limit``
     - ``hyl_mem_handler_chk.a_read_limit``,
       ``hyl_mem_handler_fv_chk.a_issued_within_limit``
   * - hyl_mem_handler
     - Every writeback entry is allocated free and freed exactly once, by a
       cancel or by its write
     - ``a_alloc_*``, ``a_written_was_sent``, ``a_idle``
     - ``hyl_mem_handler_chk.a_alloc_free``, ``a_idle``,
       ``hyl_mem_handler_fv_chk.a_alloc_ready``
   * - hyl_io_order
     - The head of an ID is its oldest entry
     - ``a_head_is_oldest``, ``a_member``, ``a_id``
     - ``hyl_io_order_fv_chk.a_head_is_oldest``, ``a_member``, ``a_id``
   * - hyl_io_bursts
     - B once per burst, after its data and every IoDone, in start order per
       ID, SLVERR when the burst failed
     - ``a_b_*``
     - ``hyl_io_bursts_fv_chk.a_b_for_member`` (with the ID),
       ``a_b_after_done``, ``a_b_in_order``, ``a_b_resp``
   * - hyl_io_bursts
     - A free entry is offered exactly when one is free, and it is free
     - ``a_free_entry``, ``a_free_index``
     - ``hyl_io_bursts_fv_chk.a_free_entry``, ``a_free_index``
   * - hyl_io_read
     - R bursts in AR order, each with its own ID, AxLEN + 1 beats and RLAST
       on the last
     - ``a_r_*``
     - ``hyl_io_read_fv_chk.a_r_in_order`` (burst and ID), ``a_r_last``
   * - hyl_io_read
     - At most 16 bursts between AR and their last R beat
     - ``a_bursts_in_flight``
     - ``hyl_io_read_fv_chk.a_bursts_in_flight``
   * - hyl_snoop_filter
     - The victim is never a way that was locked at the lookup, and there is
       one whenever a way was not
     - ``a_victim_*``, ``a_free_is_victim``
     - ``hyl_snoop_filter_fv_chk.a_victim_unlocked``,
       ``a_victim_when_unlocked``, ``a_free_is_victim``

Assumptions
-----------

Each harness assumes only what the neighbouring unit promises:

- Agents send only with a credit, and numbered flits carry their numbers.
- Slices put beat 0 of a matched line on their port exactly LATENCY cycles
  after the go and beat 1 in the next cycle, and destinations return a credit
  only for a free buffer slot.
- The tracker sends and cancels only reserved writeback entries, and sends no
  writeback of a line whose memory read waits in the handler. The memory port
  answers only reads and writes it has. The walker starts a fence only when
  none is running, and the fence start is otherwise free.
- The callers of ``hyl_io_order`` release only heads and allocate free
  entries. The write side of the bridge starts line operations of a burst only
  while its data comes in and ends only operations it started.
- The tag pipeline keeps the snoop filter's bank and range rules.

The bound checkers check the same promises in simulation where they can
(``hyl_io_order_fv_chk.a_release_head``, ``hyl_mem_handler_chk.a_send_reserved``).

Results
-------

On the current RTL ``make formal`` ran all 37 tasks, four at a time on a
machine where a layout run used four more cores, and all 37 passed. The
longest were ``hyl_io_read@order`` (61.8 s), the mutant proof of M035
(59.9 s) and that of M048 (50.2 s). On the release RTL before it, at a load
average of 17 to 19, ``hyl_io_read@order`` had hit its 600 s limit after
about 160 s of processor time, because the limit is wall time, and it passed
in 138.8 s when run alone on a quiet machine.

The table below comes from an earlier run of each task on its own, one task
at a time, with ``report.sh`` as the make runs it. An ``smtbmc`` prove task
runs its base case and its induction side by side, so no more than two solvers ran at
once. Other work kept the machine's load average between 12 and 70 on eight
cores during the run. Every task decided within its limit and passed, in
15 min 8 s in all. The memory handler's two tasks were run separately, as
said below.

The I/O read and snoop filter tasks had stopped elaborating when the SRAM
wrappers began to include the shared macro table, because their ``.sby``
files did not copy it. They carry it now. The longest task of that run was
the fabric's response class at 169.1 s, under a third of its limit.

The memory handler's two tasks were last run on their own after the
pending-write list began to keep a 16-bit key of each line in place of line
bits [15:0]. Their lines in the table come from that run, on a machine where
other simulations ran at the same time. The harness computes the key of the
line it follows and checks that every pending write of that line holds it.
The tasks had been run on their own once before, when the handler's read
offer moved to a flop and the harness began to drive the maintenance fence.
An earlier harness, run on the RTL before the read offer moved to a flop,
failed induction in 3 s on
``a_read_taken_after_write``. That assertion asks the handler to refuse a
read of a line being written, which it has taken and held in its stage
since the read check moved behind the stage, so it was replaced by
``a_read_offered_after_write``. The cover task is built with 4
reads in place of 28, because 28 reads need at least 56 steps, and the
limit of 4 is reached at step 8.

``make -C formal quick`` runs 28 tasks. They are the 25 marked in the last
column (every unit at its smaller sizes, the snoop-response class of the
fabric, the read-data bound, both memory handler tasks and the cheap covers)
and three of the mutant proofs (M021, M027 and M038). After the coherence
engine's proof was added, one run with the default two jobs passed all 28 in
2 min 51 s, make's own start included, while other work kept the load
average near 41 on eight cores. On the current RTL it passed 28 of 28 as part
of the test command. It is meant for CI, and the whole set for
runs outside it. The cover tasks show reachability within the depth given.

==================  ============  =============================  ===============  ================  =======  =======  =====
Unit                Task          Properties                     Engine           Kind              Result   Time     Quick
==================  ============  =============================  ===============  ================  =======  =======  =====
hyl_fifo            depth1        order, no loss, count          abc pdr          unbounded         pass     1.5 s    yes
hyl_fifo            depth2        order, no loss, count          abc pdr          unbounded         pass     1.7 s    yes
hyl_fifo            depth3        order, no loss, count          abc pdr          unbounded         pass     2.6 s    yes
hyl_fifo            depth4        order, no loss, count          abc pdr          unbounded         pass     3.7 s    yes
hyl_fifo            depth8        order, no loss, count          abc pdr          unbounded         pass     20.0 s   yes
hyl_rr_arb          n4            grants, bounded wait           abc pdr          unbounded         pass     1.3 s    yes
hyl_rr_arb          n9            grants, bounded wait           abc pdr          unbounded         pass     2.1 s    yes
hyl_rr_arb          n16           grants, bounded wait           abc pdr          unbounded         pass     8.0 s    yes
hyl_rr_arb          n9_cover      longest wait reached           smtbmc yices     cover, depth 12   pass     1.9 s    yes
hyl_fabric_ingress  depth2        credits, no drop, order        abc pdr          unbounded         pass     1.8 s    yes
hyl_fabric_ingress  depth4        credits, no drop, order        abc pdr          unbounded         pass     5.1 s    yes
hyl_fabric_ingress  depth4_cover  full queue drained in order    smtbmc yices     cover, depth 16   pass     1.5 s    yes
hyl_fabric          req           order, credits, no blocking    smtbmc bitwuzla  unbounded, k = 1  pass     155.5 s
hyl_fabric          ursp          order, credits, no blocking    smtbmc bitwuzla  unbounded, k = 1  pass     169.1 s
hyl_fabric          srsp          order, credits, no blocking    smtbmc bitwuzla  unbounded, k = 1  pass     107.2 s  yes
hyl_fabric          udat          order, credits, no blocking    smtbmc bitwuzla  unbounded, k = 1  pass     150.1 s
hyl_fabric          req_cover     tracked flit behind another    smtbmc bitwuzla  cover, depth 12   pass     38.4 s
hyl_fabric_match    safety        credits, one slice, beats      smtbmc bitwuzla  unbounded, k = 1  pass     174.2 s
hyl_fabric_match    progress      go within 20 cycles            smtbmc bitwuzla  unbounded, k = 3  pass     31.3 s   yes
hyl_fabric_match    reach         back-to-back lines, long wait  smtbmc yices     cover, depth 20   pass     83.0 s
hyl_mem_handler     safety        ordering, limits, fence        smtbmc bitwuzla  unbounded, k = 1  pass     35.0 s   yes
hyl_mem_handler     reach         write behind write, 4 reads,   smtbmc yices     cover, depth 24   pass     3.6 s    yes
                                  fence waited
hyl_io_order        e4            head is oldest of its ID       smtbmc bitwuzla  unbounded, k = 1  pass     3.9 s    yes
hyl_io_order        e8            head is oldest of its ID       smtbmc bitwuzla  unbounded, k = 1  pass     28.8 s   yes
hyl_io_order        e4_cover      three deep on one ID           smtbmc yices     cover, depth 12   pass     1.6 s    yes
hyl_io_bursts       b4            B once, after done, per-ID     smtbmc bitwuzla  unbounded, k = 1  pass     4.4 s    yes
hyl_io_bursts       b4_cover      second B of one ID             smtbmc yices     cover, depth 16   pass     2.7 s    yes
hyl_io_read         order         R order, RID, RLAST            smtbmc bitwuzla  unbounded, k = 1  pass     115.8 s
hyl_io_read         order_cover   second burst out               smtbmc yices     cover, depth 12   pass     6.4 s    yes
hyl_snoop_filter    set3          victim never locked            smtbmc bitwuzla  unbounded, k = 1  pass     6.0 s    yes
hyl_snoop_filter    set4          victim never locked            smtbmc bitwuzla  unbounded, k = 1  pass     7.6 s    yes
hyl_snoop_filter    set3_cover    last unlocked way chosen       smtbmc yices     cover, depth 24   pass     5.0 s    yes
==================  ============  =============================  ===============  ================  =======  =======  =====

Read-data progress
------------------

The specification lets a ready line wait at most 2 x NA = 18 cycles for the
match to grant it. The grant is registered and accepted in the next cycle, so
the go comes at most 20 cycles after the first cycle of the request. The
progress task proves that bound for one slice and one destination, both picked freely by the solver and held for the whole run,
so it covers all 72 pairs. Every slice keeps each request until it is
matched, as the tracker does. Credits for every destination may come back
at any cycle, early ones included, as long as the match never holds more
than eight. The wait counter starts again whenever the watched destination
is free but the match holds fewer than two of its credits, because the
bound is stated for a destination that has its credits.

We chose to keep that condition and make every agent meet it, rather than
prove a bound without it, because no bound can hold for a destination that
never returns its credits. Cores must offer eight data credits and return
each in the cycle after its beat, as "Channels and credits" in the Hauyne
LLC interface specification says. The I/O bridge does the same, with eight data
credits that it returns in the cycle after each beat. Its bound checker
asserts its depth (``hyl_io_bridge_chk.a_ddat_credit``), and
``hyl_fabric_bridge_fv_chk.a_bridge_keeps_credits`` asserts in every
top-level test that no line waits for the bridge while the match holds fewer
than two of its credits, except in the cycle after a match. That checker is
left out of the fabric's unit testbench, whose agent 8 returns credits at
random. With the bridge set back to four data credits, the assertion failed
in t_io_bandwidth in both builds, so it does see the shortage. The L2 models
of the testbench offer eight data credits by default but may hold their
returns back, so at the cores the wait check leaves out the cycles that are
short of credits, as the proof does.

The task is a k-induction at k = 3, so it holds at every depth and not only
near reset. Its helpers tie the match's credit counter and busy flags to the
harness's own count, keep exactly one top diagonal, and bound the wait by
the distance to the second cycle of the pair's next turn on top
(``h_wait_to_turn``). With the claims of the first cycle removed from the
RTL, the induction fails on that helper. The reach task covers a go after a
wait of more than eight cycles. We did not cover a wait of the full 19
cycles, because the cover needs 24 steps from reset and did not finish in
the time we gave it.

Mutants that cannot be killed
-----------------------------

A few rows of the mutant table change a line without changing what the
design does, so no test can kill them. We prove such a row equivalent
instead and mark it ``equivalent`` in its status column, which the mutant
run accepts for a survivor.

``formal/equiv/prove.py`` applies a row to a copy of the RTL exactly as the
mutant runner does, finding the line by its old text, and proves that copy
equal to a second copy of the unchanged RTL taken at the same time. The
method comes from the file in ``formal/equiv/`` named after the row's RTL file
(``hyl_tracker_entry.sby``, ``hyl_tag_fields.ys`` and so on). A row whose old
text is not found exactly once, or that leaves its file as it was, fails,
and so does a proof that is not decided within 600 s. Each row is a task
named after it. ``make -C formal`` and ``make -C formal equiv`` run all
five, ``make -C formal quick`` the three that take seconds, and
``make -C formal equiv@M027`` one alone.

====  =================  =====================================  ==================  ======  =======  =====
Row   Module             Built as                               Method              Result  Time     Quick
====  =================  =====================================  ==================  ======  =======  =====
M021  hyl_fabric_up      WIDTH 53                               eqy, sat            pass    6.2 s    yes
M038  hyl_maint_walker   non-inclusive                          eqy, sat            pass    6.4 s    yes
M035  hyl_tag_pipe       non-inclusive, full size, without the  yosys equiv passes  pass    93.8 s
                         filter pipeline
M027  hyl_tracker_entry  request entry and writeback slot       miter, abc pdr      pass    11.1 s   yes
M048  hyl_coh_engine     inclusive slice without the other      yosys equiv passes  pass    139.1 s
                         units, and the non-inclusive engine
====  =================  =====================================  ==================  ======  =======  =====

The times of M021, M038, M027 and M048 come from one run of those four
tasks, two at a time, with Yosys 0.69, SBY 0.68 and eqy 3bee46b, while other
work kept the load average near 41 on eight cores. The time of M035 comes
from an earlier run of the first four rows, two at a time, with the load
average near 50.

M021, M038 and M035 write a zero constant as a plain ``0`` (``source = 0;``
in place of ``source = {`HYL_AGENT_W{1'b0}};``), which has the same value at
any width. For the first two, eqy matches the nets of the two copies by name
and proves them on one merged partition. We merge because a yosys run for
each net's own partition took several times longer than the proof.

eqy could not take the tag pipeline. Merging its partitions crashed the
partitioner, and one collected group was still undecided after ten minutes.
Left alone, it made thousands of partitions. M035 is
therefore proved with the yosys passes ``equiv_make``, ``equiv_simple`` and
``equiv_induct`` in one run. They match 5,368 nets of the two copies by
name, registers included, and prove each from its own input cone, with the
other matched nets as cut points. What is compared is ``hyl_tag_pipe`` with
INCLUSIVE 0 and its default sizes (SLICE_ID 0, SET_W 10, TAG_ENTRY_W 43),
with the ``hyl_filter_pipe`` instance taken out. Its outputs become inputs
that both copies share, and its inputs are compared like outputs. This build
calls ``line_of`` in all three of its places, and the function is the same
in the inclusive build.

M027 moves the reset value of ``vict_data_reg``, which needs a sequential
proof. The harness ``tracker_entry_equiv.sv`` wraps two yosys miters of the
original and the mutated module, one as a request entry (IS_WB 0) and one as
a writeback slot (IS_WB 1). Both copies get the same inputs, free in every
cycle, with reset forced in the first cycle and allowed in any later one.
Every output is compared from the cycle after the first reset. The fields
without a reset (line, agent, op, txid, cos, way, grant, wb_index and
generation) are assumed to power up alike in the two copies, since they
stand for the same flops. abc pdr proves the miter unbounded and needs no
helper invariant.

The row's earlier note said the value is overwritten at allocation, but
allocation does not write ``vict_data_reg``. The register is read only while
``vict_reg`` is set (in ``vict_send`` and ``maint_last_ready``), and the MISS
result that sets ``vict_reg`` also writes ``vict_data_reg`` from its inputs
alone. Its reset value is therefore never seen.

M048 ties the inclusive engine's filter state write (``a_sf_state_write``)
to 1 in place of 0. In the inclusive build that net leaves the engine, runs
through ``hyl_slice`` to the tag pipeline's input of the same name, and ends
there in a tie-off, because the inclusive tag pipeline builds no snoop filter.
The engine alone differs on that output, so we compare the whole inclusive
slice (SLICE_ID 0, SET_W 10) instead. The tracker, replacement, data array,
data buffer, memory handler, maintenance walker and SRAM macros are cut out
as in the M035 proof, so what is compared is the tag pipeline with its
arbiter, the engine with its snoop queue and the slice's own logic, registers
included. Nets that drive nothing are removed before the match. Without
that step ``equiv_make`` would pair the mutated net itself, which differs by
design, since it keeps its name in both copies. The passes then prove all
8,158 ``$equiv`` cells. The same script goes on to compare the non-inclusive
engine alone on every output and register (507 cells). The slice proof does
not build that branch of the file, and a row there would otherwise pass
unseen.

To check that each method can fail, we applied faults that do change the
design, from a scratch table and not as tasks. ``source = 1;`` in
``hyl_fabric_up`` failed under eqy, a reset value of 1 for ``vict_reg``
failed under pdr with the outputs apart at step 2, and
``line_of[bit_index] = 1'b0;`` on the set bits failed under the equiv passes.
Against the coherence engine's script, ``a_tag_valid = 1'b1;`` in place of
``d_valid_bit`` in the inclusive table failed the slice on ``a_tag_valid``,
and a reset value of 1 for the snoop queue's ``held_reg`` failed it on that
register. ``a_lock = 1'b0;`` in place of ``f_lock`` in the non-inclusive
branch passed the slice and failed the engine on ``a_lock``. Setting
``a_sf_write`` to 1 in the inclusive branch, another output that the
inclusive tag pipeline only ties off, passed like M048.

``dv/mutants/draw.py`` no longer offers an operator whose new text has the
value of the old one. That is a line that is unchanged apart from spacing,
or an assignment whose old and new right-hand sides are both zero constants.
Rows already in the table stay. A dry draw of 30 rows into a copy of the
table (seed ``dry1``) drew none of that kind, where about 200 lines of the
RTL would have offered one before.

Changes that keep the logic
---------------------------

A change meant to leave the logic as it was, such as moving repeated rows
into a shared unit, is proved equal to the revision before it with
``make -C formal equiv-rev REV=<commit>``. The target takes the older
``rtl/`` from git and compares the slice of each build with the yosys
passes ``equiv_make``, ``equiv_simple``, ``equiv_induct`` and
``equiv_status -assert``. The tracker, the data array, the data buffer and
the memory handler are cut out, so their outputs become inputs that both
copies share, and the SRAM macros are black boxes. Everything else in the
slice is compared: the tag pipeline, the coherence engine and its action
tables, the snoop filter's pipeline, replacement and the maintenance walker.

The change that gave both action tables one decode unit
(``hyl_coh_decode``) and moved their encodings into the include, together
with the tidying of the tag front's, the tag pipeline's and the slice's
wiring that followed it, was proved equal to the revision before them in
both builds (8,521 equivalence cells inclusive and 10,419 non-inclusive).
The two waiting-order fixes that came after change the logic on purpose
and are checked by the tests.

What is not proved
------------------

- The read-data bound is proved for a slice that keeps its request up. The
  tracker drops its requests in a cycle when a data array write would take
  the buffer's read port from the first beat, and the wait across such a
  break is not covered.
- The fabric's slice input arbiters give each waiting queue head its turn
  within eight other grants (the ``hyl_rr_arb`` proof at N 9), but the
  fabric proof itself checks only the next-cycle step, not the wait.
- The I/O write path is proved through its order block and its burst
  tracker, not end to end from AW to B.
- The snoop filter proof covers the victim choice only. Its hit, presence
  and NRU contents are left to the unit test.
- The read-data bound is proved for a destination that holds two credits
  whenever it is free. That the I/O bridge's eight credits keep this
  condition is checked in the top-level tests (``a_bridge_keeps_credits``)
  and not proved.
