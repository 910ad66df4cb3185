Design review
=============

Each row is a fault in the architecture plan (Hauyne LLC architecture) or in
the design, with its fix and the tests, models or proofs that show it. Rows 1
to 12 were found before design work by working concrete cases through the
plan, and rows 13 to 17 in a second pass over it. Rows 18 to 21 come from the
closure changes (a parallel memory read beside a filter victim's
back-invalidation, range walks by address, a guaranteed scan share and the
timing rule at unit crossings), and rows 46 to 50 from the timing changes
(pass arbitration in two cycles, a registered I/O and maintenance retirement
pick, the memory read completion registered at the slice input and a
registered replacement mask). The other rows from 22 on are faults that
tests, runs and proofs found in the design itself, and gaps in its
verification.

A test named here is a ``make test`` case. Model runs are ``make model``
runs, and the superseded rule that each one replays is listed in "Protocol
and pipeline models".

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A holds X in M with a WriteBack in flight. B's ReadShared snoops A,
       which answers from its writeback buffer without a dirty flag. B gets F,
       the WriteBack is dropped as stale, and B's silent eviction loses the
       data.
     - data corruption
     - Snoop data carries a dirty flag. Dirty SnpShared data is written into
       the LLC (to memory in the non-inclusive build on an LLC miss).
       ReadUnique grants M exactly when the data came dirty.
     - ``t_wb_cross_snoop``, message model (``OLD_WB_BUFFER_CLEAN``, both
       builds), ``t_model_wb_buffer_dirty_flag`` (passes in both builds)
   * - 2
     - An I/O read snoops an M owner with SnpOnce. The response can only say
       I or S, so presence loses the owner and its later WriteBack is dropped,
       or another core is granted E beside the M copy.
     - data corruption
     - The SnpOnce response says "unchanged" and never changes presence, also
       when it comes from a writeback buffer.
     - Message model (``OLD_SNPONCE_CHANGES_PRESENCE``,
       ``OLD_SNPONCE_BUFFER_ANSWERS_I``), ``t_io_snponce_owner``,
       ``t_model_snponce_owner_presence``,
       ``t_model_snponce_writeback_buffer``, ``t_io_read``
   * - 3
     - Both I/O ways are taken by younger acquired writes of one ID that wait
       to commit behind an older write, which waits for an I/O way (or behind
       a core miss that does).
     - deadlock
     - Writes with one ID are acquired one at a time, and each commits as soon
       as its IoReady arrives. A zero I/O mask is refused.
     - Pipeline model (``OLD_IO_COMMIT_IN_ORDER``), ``t_io_ways_deadlock``
       (I/O mask at two ways, one ID and eight IDs, core misses in the set),
       ``t_model_io_commit_order``, ``t_io_order``, ``t_io_mixed``,
       ``t_random_io``
   * - 4
     - Non-inclusive build, one-way class mask. A miss holds the only way for
       its fill and back-invalidates a filter victim held M, whose dirty data
       needs an LLC way.
     - deadlock
     - Snoop data goes into the LLC only when the line is present, otherwise
       to memory through a writeback buffer entry reserved before the snoop.
       Only core WriteBacks allocate.
     - ``t_one_way_mask``, message model (non-inclusive run)
   * - 5
     - A pass decides to park while the way holder retires or a class mask
       is written. The wake finds no parked entry and the entry sleeps forever.
     - hang
     - Wake events are matched against the passes in flight, and a pass whose
       park reason fired during its flight returns to arbitration.
     - ``t_model_wake_in_flight``, ``t_one_way_mask``,
       ``t_mask_change_locked``, pipeline model
       (``OLD_NO_WAKE_MATCH_IN_FLIGHT``)
   * - 6
     - A miss back-invalidates victim V, whose dirty data goes to memory. The
       miss's memory read fails, nothing is filled, and V's stale LLC copy is
       served to the next reader.
     - data corruption
     - The fill always writes the victim way, with the new line or as invalid.
     - ``t_model_victim_fill_read_error``, ``t_mem_read_err``, message model
       (``OLD_VICTIM_KEPT_ON_READ_ERROR``)
   * - 7
     - Two hits on one data bank arbitrated in consecutive cycles collide in
       the second row's cycle.
     - data corruption
     - A pass that uses the data array holds its bank for two cycles.
     - Bound assertions in the data array and tag pipeline checkers, run in
       every test, ``t_uniform_hits``, pipeline model (data bank assertion).
       A directed test that aims hits at one bank is not written.
   * - 8
     - The hit path missed the write stage and the wait for beat 1, giving 17
       or 18 cycles.
     - target miss risk
     - The data read leaves from decide, a new request is arbitrated in the
       cycle it is written, and the match is requested once beat 0 is written.
     - ``t_hit_latency``
   * - 9
     - A store stream with dirty victims. Writeback entries held until the
       write response allow 0.074 writes per cycle against 0.2125 needed.
     - target miss
     - An entry is freed when its write data is accepted, and the address
       waits in a 24-entry pending-write list.
     - ``t_stream_dirty``
   * - 10
     - A core re-reads a line it dropped silently from E. Presence still names
       it, and the home snoops the requester.
     - target miss
     - The requester's own bit is removed from presence before the decision
       (except for Upgrade).
     - ``t_stale_own_bit``, ``t_uniform_hits``
   * - 11
     - Locked-way mask, victim choice and the victim entry mux after the SRAM
       come to about 24 gate levels, over 2.5 ns.
     - timing
     - The mask is registered early, the victim is picked in decide from
       registered bits, and the victim entry is read again in the write slot.
     - Slice timing at 2.5 ns in ``make synth``
   * - 12
     - CompAck shares a per-source FIFO with evictions, and with noisy clean
       evictions the uniform-hit test falls to about 62% of port bandwidth.
     - target miss
     - CompAck travels in the snoop-response class.
     - ``t_compack_class``, ``t_uniform_hits``
   * - 13
     - Non-inclusive build. A holds X in M over an old clean LLC copy. A miss
       to Y takes X's LLC way and X's filter entry. SnpInv returns dirty X,
       which is written into the LLC way, and the fill of Y overwrites it.
     - data corruption
     - A filter victim locks its line's LLC way until the dirty data is
       placed. If a fill (also its own) already holds that way, the data goes
       to memory and the way is left to the fill.
     - Message model (``OLD_SNOOP_DATA_INTO_REPLACED_WAY``),
       ``t_model_filter_victim_replaced_way``
   * - 14
     - Both cores' read-data buffers are full and each needs to evict before
       installing. The WriteBacks wait behind active ReadUniques whose data
       cannot be delivered without credits.
     - deadlock
     - An L2 sends a request only after reserving space for the whole reply,
       and accepts read data, responses and snoops without waiting for an
       eviction.
     - ``t_random_private``, ``t_random_shared`` with the L2 models obeying
       the rule, and the credit model (``OLD_READ_DATA_WAITS_FOR_EVICTION``,
       two lines and two cores). The message model has one line and no
       credits, so it does not cover this case.
   * - 15
     - A partial I/O write whose line read fails merges into error data and
       commits it as good.
     - data corruption
     - The current line carries ``err``. The bridge sends IoCancel and answers
       SLVERR, and the slice writes nothing and retires the entry on IoCancel.
     - Message model (``OLD_IOREADY_WITHOUT_ERROR``), the I/O bridge's unit
       test, ``t_io_partial_read_fail``, ``t_model_io_partial_read_error``
   * - 16
     - One-way class mask. A woken entry loses the freed way to a new request
       again and again, so it never retires.
     - hang
     - Each contended resource (way, filter way, memory read slot) goes to its
       waiters in age order. A new request that needs a resource with an older
       parked or woken waiter parks behind it.
     - ``t_one_way_mask``, pipeline model (``OLD_NO_AGE_ORDER``, retirement
       bound), ``t_model_memory_slot_age_order``
   * - 17
     - Clean and flush do not say what happens to dirty data in the cores'
       L2s, so a flush can leave the newest data in an L2 while memory is
       reported clean.
     - data corruption
     - Maintenance transactions look up the LLC and the filter. A clean
       sends SnpOnce to an exclusive owner, because an E owner may have
       written its line silently, and a flush sends SnpInv to every holder.
       The newest data goes to memory, and done waits for the write
       responses.
     - ``t_maint_clean_set_way``, ``t_maint_flush_set_way``,
       ``t_maint_clean_range``, ``t_maint_flush_range`` (lines held M and
       silently written E), ``t_maint_traffic``, ``t_maint_traffic_io``,
       ``tb_maint_walker``, and the message model's maintenance runs (both
       builds, two cores, one clean or flush transaction on the line, without
       the walk).
   * - 18
     - Non-inclusive build with the memory read beside the back-invalidation.
       Miss R's filter victim V is held M by core 1 and clean in LLC way w. R's
       fill picks w. V's dirty data is written into w because V is present
       there, and R's fill (or its invalidation after a read error) then
       overwrites it.
     - data corruption
     - V's dirty data goes into its LLC way only when no pass replaces that
       way, the requester's own fill included. Otherwise it goes to memory
       through the writeback entry reserved before the SnpInv.
     - ``t_backinv_fill_way`` (both builds, with and without a read error),
       ``t_model_filter_victim_replaced_way``, message model
       (``OLD_VICTIM_DATA_INTO_OWN_FILL_WAY``), ``a_overlap_one_victim``,
       ``t_stream_dirty``. A victim held exclusive in another LLC way keeps
       that way locked and its dirty data waits in the writeback entry for a
       home pass that writes it there. The read is serial only for a victim
       outside the LLC, held exclusive, beside a dirty fill way.
   * - 19
     - The registers at unit crossings, one initialization flag per macro
       column, a range cursor and a scan wait counter add about 200 flops to
       a non-inclusive slice that has one to spare.
     - target miss
     - Initialization writes zeros through the write stage's own registers,
       RAM wrappers of one macro row drop their row select, the memory
       handler and data buffer lose 23 flops, and the walk by address reuses
       the walker's request register, paid for by narrower walker counters.
     - ``make synth`` flop report per slice in both builds
   * - 20
     - All 32 entries stay busy under core traffic and each one that retires
       is refilled at once. A scan that hits finds no free entry, rolls back
       and rescans without end.
     - hang
     - A scan that has waited 16 cycles holds back request passes until it
       has its pass. A maintenance transaction that finds no free entry
       takes the next one, with the request ready low in that cycle, and the
       walker starts no visit meanwhile.
     - ``t_maint_flush_saturated`` (watchdog at the specification's bound
       under traffic), ``t_slice_full_maint`` (walks with all 32 entries of
       the slice busy), ``t_maint_uniform_hits``, ``tb_tracker``,
       ``tb_maint_walker``
   * - 21
     - The read-data match crosses into the fabric and back through two
       arbiters in one cycle of the hit path, against the rule that every
       crossing is flop to flop.
     - timing
     - Kept as the one stated exception. The match pointers now move in the
       cycle after a match, which took its grant and accept masks off the
       path. The busy flags still miss by 140.7 ps in a fabric run with the
       request at its measured arrival. Registering the grant needs the
       tracker to hold its request a cycle longer and costs one hit-path
       cycle, and was not done.
     - ``make synth``, ``t_hit_latency`` (15 cycles at this change, 16
       since the two-cycle pass arbitration)
   * - 22
     - The memory read response crossed from the memory port's R queue into
       the slice with no register and ran through a 60-load net and the
       poison flags of every buffer slot (-1,216 ps).
     - timing
     - The port drives each slice's R and B from flops, the memory handler
       offers reads from a flop, and each poison flag decodes its own
       writers.
     - ``make synth``, ``t_stream_clean``, ``t_stream_dirty``,
       ``tb_mem_handler``
   * - 23
     - A tracker entry's state takes the snoop response over about 2.4 ns of
       tracker logic (-368 ps in a non-inclusive slice run), although the
       fabric already drives that input from a register.
     - timing
     - None yet. It is listed under Known issues in the release notes.
     - ``make synth``
   * - 24
     - A range clean or flush of one line visits every set and way of every
       slice, so it takes as long as flushing the whole cache.
     - target miss
     - A range smaller than a slice's line places is walked by address, one
       step per line, and each slice takes only the lines it is home for.
     - ``t_maint_range_addr``, ``t_maint_range_threshold``,
       ``t_maint_range_refuse``, ``tb_maint_walker``
   * - 25
     - The I/O bridge offered four data credits, so at full rate its lines
       waited with no credit, outside the condition of the read-data bound
       (``t_io_bandwidth``, about cycle 402).
     - target miss
     - The bridge offers eight data credits and returns each in the cycle
       after its beat.
     - ``t_io_bandwidth`` with ``a_bridge_keeps_credits``, the match's
       progress proof
   * - 26
     - A filter way is released while a pass for its set is in flight and no
       entry waits on the set yet. The pass parks and is never woken.
     - hang
     - The filter's way-release wake is sent whether or not an entry waits.
     - ``t_one_way_mask`` (non-inclusive, seed 52)
   * - 27
     - A non-inclusive ReadShared that misses the LLC fills the line before
       snooping an M owner, and the owner's dirty data went into the LLC
       instead of to memory as the specification says for a line the LLC did
       not hold.
     - wrong state
     - The dirty data goes to memory through a writeback entry and the
       filled way is written invalid.
     - ``t_one_way_mask``, ``t_mask_change_locked`` (non-inclusive)
   * - 28
     - A buffer slot filled from memory and then overwritten by one beat
       alone would read a stale other beat, because the fill flag covers the
       whole slot.
     - data corruption (latent)
     - No RTL change, because a flag per beat costs 32 flops and no tracker
       path writes one beat alone. The buffer's checker fires on any read of
       the stale copy.
     - ``a_out_rd_newest`` and ``a_arr_rd_newest`` in every test,
       ``tb_data_buffer/copy`` (fires on a copy with the guard removed)
   * - 29
     - The I/O read and snoop filter proofs no longer elaborated once the
       RAM wrappers included the shared macro table.
     - check that cannot run
     - The proofs copy the macro table.
     - ``make formal``
   * - 30
     - Layout of the non-inclusive slice: the request valid reached a tracker
       entry's state through the search for the first free entry and missed
       WC setup by 36.2 ps.
     - timing
     - The tracker keeps the first free entry one-hot from registered state.
     - ``make pnr PNR_BUILD=noninc`` (+66.7 ps at WC)
   * - 31
     - The gate-level top test could not run, because synthesis dropped the
       slice's commit hooks and the testbench waited for the initialization
       of 1,024 sets.
     - check that cannot run
     - The hook wires carry ``keep`` under a define of that target alone,
       and the testbench's wait follows its set count.
     - ``make gate-test`` (both builds)
   * - 32
     - Non-inclusive build. A snoop-done or fill pass that the write stage
       held for a writeback buffer entry or a snoop queue place came back as
       a request pass, although the hold had dropped its filter state write.
       The entry decided again and sent a second SnpShared to the owner, or
       ran a request pass in the middle of a filter eviction.
     - wrong state
     - A held completion pass comes back as the same pass, in an entry state
       of its own taken from an unused state code.
     - ``t_slice_full_maint`` (non-inclusive, seeds 164 and 166),
       ``a_no_request_while_evicting``
   * - 33
     - The I/O port accepted a 17th and 18th read burst while 16 waited for
       their R beats, because only the burst queue was counted and not the
       burst in the R walker or a last beat held in the R register. The read
       proof had proved the wrong bound of 18.
     - protocol violation
     - ARREADY counts the queue, the walker and a held last beat, and the
       queue is one entry shorter.
     - ``t_slice_full``, ``tb_io_bridge``, ``hyl_io_read@order``
       (at most 16), ``a_bursts_in_flight``
   * - 34
     - Non-inclusive build. An IoRead that missed held no filter entry, so
       another miss could take that entry as its victim and back-invalidate
       the line while the read was out.
     - wrong state
     - The IoRead holds its line's filter entry until it completes.
     - ``t_io_ways_deadlock`` (non-inclusive, seed 116), ``t_random_io``
   * - 35
     - Mutants that survived their tests: a refused core data beat, the
       memory handler's fence, the buffer's memory-side read valid, three
       rows of the filter action table and one of the coherence engine.
       Five more rows write a value the line already writes or reach only an
       unused tie-off.
     - check that cannot run
     - New unit-test checks and two top-level tests kill the first eight.
       M021, M027, M035, M038 and M048 are proved equivalent, and the
       drawing script no longer offers a fault of the same value.
     - ``make mutants`` (every row), ``make -C formal equiv``,
       ``t_readshared_lost_dirty``, ``t_io_cancel_victim``
   * - 36
     - In a full proof run six of 32 tasks reached their time limit, the I/O
       read and snoop filter proofs had stopped elaborating, and the memory
       handler's harness left the maintenance fence undriven.
     - check that cannot run
     - The proofs carry the shared macro table, the memory handler's harness
       drives the fence, and every task decides on its own within its limit.
       The tasks that decide in seconds run in CI.
     - ``make formal``, ``make formal-quick``
   * - 37
     - The models did not hold read data against evictions (second review,
       case 2) or clean and flush under traffic (case 5), nor the parallel
       memory read of a non-inclusive miss with a filter victim.
     - check that cannot run
     - The credit model holds read data against evictions, the message
       model runs clean and flush under traffic and the parallel read with
       the victim's data held for its home step, each with the superseded
       rule kept as a replay.
     - ``make model`` (both builds), ``make -C model old``
   * - 38
     - Coverage was last measured before the snoop filter was connected,
       only the totals failed the run, and three cover points of the test
       plan were measured by near-equivalents because the commit hook cannot
       see park reasons or writeback buffer occupancy.
     - check that cannot run
     - The coverage run fails on any RTL file under 90% of its lines or
       branches. The cover module reads the tracker's park reason and the
       memory handler's free writeback entries through the bind. The
       register block's unit test drives its bus race-free, so it runs in
       Verilator, and ``t_cover_noninc`` reaches the snoop-queue park.
     - ``make coverage`` (on the RTL before the changes of rows 42 and
       45, run in parts: every file at 90% or more of its lines and
       branches, 46 of 46 cover points, three pieces of
       ``hyl_filter_actions`` unreached, as the release notes' Known issues
       give them)
   * - 39
     - The random regression had not been run on the final RTL.
     - check that cannot run
     - ``make regress`` runs three random tests on 50 seeds of 100,000
       cycles in both builds.
     - ``make regress`` (all 300 runs pass on the release RTL, and the 96
       runs made on the RTL before the changes of rows 42 and 45, seeds
       1001 to 1016, pass)
   * - 40
     - The full design missed 2.5 ns by 311 and 266 ps after fan-out repair.
       The tracker put a 40-way line compare, an encoder and a second
       compare in front of entry state and queue positions, the pass
       arbiter four same-set compares and a nine-cell grant ID chain in front
       of the S1 registers, and the read-data match crossed into the fabric
       and back in one cycle.
     - timing
     - One-hot retirement and list checks, the two arrival compares side by
       side, queue sizes in counters, the set count and the write stage's
       wait state looked up in decide, per-requester blocked bits registered
       a cycle ahead, the grant fields as OR trees, the walker's scan grant
       registered, and the match's grant registered with the slice's idle
       stage removed, so the hit path stayed at 15 cycles. The clock was
       still missed after this change (-362.2 and -357.1 ps after repair),
       then in the 40-way arbitration and the tracker's retirement pick.
       The release RTL's figures are in the release notes' results table,
       and the paths that still miss are under Known issues.
     - ``make synth``; bound assertions on the counters, the set count, the
       decide-stage lookups and the blocked bits; ``t_set_storm``,
       ``t_same_set_arrivals``, ``t_queue_exhaust``, ``t_ddat_hotspot``,
       ``t_ddat_fanout``, ``t_ddat_mixed``, ``t_ddat_latency``,
       ``tb_fabric``; the ``make formal`` tasks
       ``hyl_fabric_match@safety``, ``@progress`` and ``@reach``
   * - 41
     - With one core fed by every slice, a slice sends its lines for that
       core lowest tracker entry first, and one line waited 1,245 cycles
       while 63 younger lines of the same slice went ahead.
     - starvation within the retirement bound
     - None. The specification now says that the order of a slice's lines
       for one destination is free and that only the retirement bound limits
       the wait.
     - ``t_ddat_hotspot`` measures the worst wait
   * - 42
     - Writing the waiting rules into the specification showed three cases
       in which a younger entry takes a resource ahead of an older waiter: a
       non-inclusive WriteBack fill, the oldest set waiter that leaves to
       wait for a writeback buffer entry, and the victim writer's buffer
       entry.
     - ordering, bound reasoning
     - A non-inclusive WriteBack that fills now parks behind the older
       waiters of its set. An entry that holds a writeback buffer entry
       outside a victim phase passes as its set's head, so a waiter that
       left for a buffer entry keeps its age in the set. A WriteBack
       claims the victim writer by asking for a writeback buffer entry,
       which it takes from the tracker's pool in age order, and parks on
       its set while the writer serves another WriteBack.
     - ``t_order_noninc_wb_fill``, ``t_order_set_wb_leave`` and
       ``t_order_wb_entries`` pass in both builds.
   * - 43
     - The tracker, the tag pipeline stages, the pass arbiter, the
       read-data match and crossbar and the walker's registered grant had
       no mutant rows on their rewritten logic. M054 survived every test,
       because no test made an inclusive Upgrade from a core that alone
       holds the line.
     - check that cannot run
     - Rows M055 to M103 were drawn on the rewritten files, at least three
       in each, and every one is killed. ``t_lone_upgrade`` kills M054.
       ``tb_tracker`` now meets a writeback cancel with a write-stage drop
       and fails if the meeting never happens. M021, M035 and M038 keep
       their proofs, and real faults on their neighbouring lines were added
       as new rows.
     - ``make mutants`` (every row), ``tb_tracker``, ``tb_fabric``,
       ``tb_maint_walker``, ``t_lone_upgrade``, ``t_io_write_hit_way``,
       ``t_model_wake_in_flight``
   * - 44
     - The specification's credit condition for the read-data bound was
       looser than the one the match is built and proved for. It let the
       destination's credits drop below two in the cycle after another line
       was taken. A random run of the match alone under that wording saw
       grants 26 and 35 cycles after the request, against the 18 stated.
     - specification error
     - The specification now states the condition as built: in every cycle
       of the wait, two credits in the next cycle, counting returns and the
       credits of a line taken in this cycle. An agent with eight credits
       that returns each in the cycle after its beat meets it.
     - ``make formal FORMAL_TASKS=hyl_fabric_match@progress``,
       ``tb_fabric``
   * - 45
     - A reading of the RTL before release found rows that both action
       tables repeated (the requester and presence decode, the choice of the
       request's own snoops and of a maintenance transaction's snoops, and
       the granted state and presence mode), encodings copied into several
       files, nets listed as unread in the tag pipeline that its stages do
       read, and sizes written as numbers where a define exists.
     - maintainability
     - Both tables take the shared rows from one unit (``hyl_coh_decode``),
       the presence modes, replacement updates, filter states and way
       selections are defines of the include, and the nets, sizes and
       comments were corrected. Left as they are and listed in the known
       issues: copies of the tag width and slice number in the tag and
       filter pipeline files, four copies of a lowest-bit pick and some
       alias wires in the tracker, and a write stage that writes the tags
       and the data array even for a pass that it holds back.
     - ``make -C formal equiv-rev`` (both builds' slices equal to the
       revision before), ``make lint``, ``make test``
   * - 46
     - Every line in tag bank 0. A WriteBack is picked and then refused at
       the grant, because a read granted three cycles earlier takes the tag
       bank in its write stage. In that cycle the pre-select skips the
       WriteBack (its set is the held candidate's) and picks a lower-class
       read, whose grant blocks the WriteBack's next try. The pattern
       repeats, so the WriteBack, a fill or an urgent scan starves.
     - hang
     - The tag-bank, data-bank and command-slot rules are applied in
       pre-select from the held candidate and the passes in flight, before
       the round-robin, and a pointer moves only on a grant. The grant
       refuses only a candidate whose requester stopped wanting the pass or
       changed its data use.
     - ``t_one_tag_bank`` (both builds, retirement watchdog), the bounded
       wait of the arbiter's checker, pipeline model (``WAIT_BOUND``)
   * - 47
     - Candidate C reads the locks of set X in its grant cycle while the only
       holder of C's one allowed way retires on CompAck. The wake finds no
       parked entry and C is not in flight yet, so C parks at decide and is
       never woken. The same holds for a mask write, and for an active-line
       compare against an entry that retires in that cycle.
     - hang
     - The held candidate is matched against wake events like a pass in
       flight, and a match travels into S1 with the pass, which then goes
       back to arbitration instead of parking. In this RTL the locks, set
       waiters and line compare are read in S1, after the grant cycle, so
       the match only adds a retry.
     - ``tb_tracker_align`` (retirements and mask writes at every offset of
       a new pass), ``t_mask_lock_align``, pipeline model (without the match
       it deadlocks)
   * - 48
     - The registered retirement pick holds entry E. E retires, but the pick
       formed in that cycle still sees E's old state and holds E again. E is
       reused for a new request and the stale pick retires it.
     - data corruption
     - An entry retires on the pick only while its own state wants that
       retirement, and the next pick leaves out the entry held now. A retired
       entry wants nothing in the next cycle, which the checker asserts, so
       the plan's register of the entry retired last is not needed.
     - ``tb_tracker_align`` (back-to-back retirements in a full tracker with
       reuse in the next cycle), ``t_retire_reuse``, tracker checker
   * - 49
     - The candidate as a one-hot vector, a one-hot retirement pick, separate
       want registers and four 16-bit replacement masks add up to about 200
       flops against about 100 of room in the non-inclusive slice.
     - target miss
     - The candidate keeps an index, set, data use and class (21 flops) and
       replaces 40 blocked bits, the pick keeps an index (6), the senders'
       round-robin pointers are indices (20), and one candidate mask replaces
       the separate allowed mask and valid bits (15 fewer).
     - ``make synth`` flop report per slice, both builds
   * - 50
     - Saturating core traffic puts a CompAck or a writeback slot retirement
       in every cycle, so the registered I/O and maintenance pick, which
       waits for a free cycle, never retires and the walk bound cannot be
       stated.
     - hang
     - A pick that has waited a cycle goes first in the next one, ahead of
       both CompAck and slot release, and the CompAck is held back for that
       cycle. The checker asserts that a wanting entry retires within 65
       cycles.
     - ``t_maint_flush_saturated``, ``t_maint_flush_ackstorm``,
       ``tb_tracker_align`` (both builds, CompAcks in every cycle for
       stretches of up to 34 cycles against waiting retirements), tracker
       checker
   * - 51
     - A slice-level test found a fill's first beat leaving the slice one
       cycle before its commit. A go answers a request of two cycles before,
       and in the cycle after an entry's delivering write stage the entry
       took a go that another entry of the same destination had asked for.
     - specification error in the RTL (hook order)
     - The entry made ready by the previous cycle's write stage does not
       take a go in that cycle, and the go passes to the entry that asked
       for it.
     - ``tb_tracker_align``
   * - 52
     - The leftovers of row 45. A held pass wrote its tag and data array
       write and wrote them again when it came back, the tag width, slice
       number and scan field positions were computed in several files, the
       tracker wrote its lowest-bit pick out several times and kept alias
       wires, and the read-data match's credit count assumed two credits a
       line.
     - maintainability
     - A held pass writes nothing. The include defines the tag width and the
       scan fields once and the slice number is a sized parameter, the
       tracker uses one lowest-bit function and named port widths, and the
       match takes its credits per line from the link's beats per line, with
       an assertion that ties the two.
     - ``t_held_writes`` (held fills and home passes that would write, with
       the tag pipeline checker's assertion that a held pass writes no tag
       and no data), ``make lint``, ``make test``, the match's proofs
   * - 53
     - Two pieces of the action tables were never reached. A request or
       maintenance pass that is not its line's head cannot occur, because
       such entries join their line's list when they are allocated and ask
       for a pass only at its head. The memory handler and the data buffer
       each registered the same seven bits of the memory read completion.
     - area
     - Neither table tests the head bit on a request pass, and the tag
       pipeline checker asserts that a request pass is its line's head. The
       handler and the tracker take the completion from the buffer's
       register, seven register bits fewer in the RTL. Synthesis had
       already merged the two copies.
     - Tag pipeline checker in every top-level test, ``tb_mem_handler``,
       ``tb_data_buffer``, the memory handler's proofs
   * - 54
     - Mutant M039, the lock of the way into which a ReadShared's dirty
       snoop data is written before it goes to memory, survived every test.
       With the fault the way is unlocked from that pass until the grant, and
       a WriteBack that misses the LLC can write its line into the way.
     - verification gap
     - A test releases a WriteBack of another line of the set at a sweep of
       offsets around the owner's answer, under a one-way class mask.
     - ``t_readshared_way_writeback`` kills M039
   * - 55
     - Non-inclusive build. Core 1 holds X in M and the LLC does not hold X.
       Core 2's ReadShared reads memory and fills X clean before it sends
       SnpShared, so it waits a whole memory latency for data it then does
       not use. The transaction table snoops the owner first and reads memory
       only as the fallback. A ReadUnique with an owner or sharers and an
       Upgrade whose requester's bit is clear did the same.
     - specification deviation
     - A miss whose filter entry shows holders that the table snoops takes
       and locks its LLC way in its request pass, with the victim rules
       unchanged, and queues no memory read. Its ``FILL`` pass writes the
       line's tag into the way as invalid and sends the snoops. Clean snoop
       data then fills the way. Only when no snoop brings data is memory
       read, and that data fills the way, or a read error writes it invalid.
       Dirty snoop data leaves the way invalid (row 56). A miss with nothing
       to snoop reads memory at once.
     - ``t_noninc_owner_snoop_first``, ``make model`` (the non-inclusive
       runs reach the owner's WriteBack crossing the miss, the owner's silent
       drop, an Upgrade after a back-invalidation, an I/O write behind the
       miss and a failed fallback read)
   * - 56
     - Non-inclusive build, snoop-first miss. Core 1 holds X in M and core
       2's miss of X has taken a way. Core 2's ReadShared gets core 1's dirty
       data, or its ReadUnique gets it and is granted M. Either could write
       the data into the way, but the LLC did not hold X when the request
       was decided.
     - decided question
     - Dirty SnpShared data goes to memory through the writeback buffer and
       the way stays invalid, as the table's rule asks for a line the LLC
       does not hold. An M grant writes no LLC copy and also leaves the way
       invalid. The model reports a clean LLC copy that memory does not hold
       when either data is written into the way as clean. Written as dirty,
       SnpShared data loses nothing, so only the table's rule excludes that.
     - ``t_noninc_owner_snoop_first``, ``make model``
       (``hyl_protocol-noninclusive``)
   * - 57
     - Reset is held for four cycles with no ECC error in the run. ECC_LOG[s]
       then reads VALID clear but ROW and BANK as they powered up (X in a
       four-state simulation), against its reset value of 0.
     - register value
     - ROW and BANK reset with the rest of the log.
     - ``t_reset_regs`` (random initial state, compare that fails on X),
       ``tb_apb_regs``
   * - 58
     - Non-inclusive build. A request's first pass back-invalidates a filter
       victim held exclusive outside the LLC and counts a miss, finds no free
       way once the victim is settled and parks, and its wake-up pass decides
       the miss again and counts a second time.
     - counter value
     - READ_HIT and READ_MISS pulse at the request's commit, with the
       lookup of that pass, so each request counts once in both builds.
     - ``t_read_events_once``, the slice checker's ``a_read_event_once``
   * - 59
     - Dirty streams whose lines of one set and slice share PA[21:16] (a
       column walk with a power-of-two pitch). The pending-write list kept
       line bits [15:0], so a miss matched the write of its own dirty victim
       and waited for that write's response, and every read behind it in
       decision order waited too, down to 30% of the memory ports.
     - performance
     - The list keeps a 16-bit fold of the whole line in the same flops, and
       every compare uses the same fold, so lines of one set match only when
       their tags differ by a fold of zero.
     - ``t_stream_dirty_stride``, ``tb_mem_handler``, ``make formal``
       (``hyl_mem_handler@safety``)
   * - 60
     - A waiter of a set leaves its set's queue for a writeback buffer entry
       (or a snoop queue place), finds its way taken when it has the entry
       and parks on the set again at the tail, behind a younger miss of
       another class that parked meanwhile. The younger miss takes the next
       free way first.
     - ordering
     - Such a waiter becomes the front entry of its set, kept in two spare
       codes of the entry state, and rejoins the set's queue at its head.
       Rows 62 to 64 close the cases that this fix left open.
     - ``t_order_wb_rejoin_age``, ``t_order_set_rejoin_young``,
       ``t_order_snpq_set_class``
   * - 61
     - Layout of one slice. The port delays counted from the clock port while
       the slice's registers see the clock after its tree (over 500 ps at the
       slow corner), so repair padded nearly every input for hold (28,729
       hold buffers in the non-inclusive slice), and the padding stayed in
       the input's setup path, whose reported slack then overstated the real
       one by the insertion delay.
     - timing sign-off
     - Every port delay counts from the clock pin of one register of the
       slice, so it follows the built tree at each corner. Sign-off reports
       the tree's latency and the hold buffers.
     - ``make pnr-all`` (Hauyne LLC layout, "Results")
   * - 62
     - W1, the oldest waiter of set S, waits for a writeback buffer entry
       outside the set's queue, and Y of another class waits on S behind
       it. When a way that both classes may take comes free, Y is woken as
       the set's new head and takes it while W1 still waits.
     - ordering
     - While a set's front entry waits outside the set's queue, S1 takes the
       ways of its class mask, as the masks are then, out of the candidates
       of every other pass on the set, except a way that the pass's own
       entry holds already, so a younger pass takes only ways the front
       entry may not. A front entry that goes on wakes the set's head.
     - ``t_order_front_age``, ``t_order_set_wb_leave``
   * - 63
     - W1 leaves the queue of set S for a writeback buffer entry, W2 is woken
       as the new head and leaves it for a snoop queue place, and W2 gets
       its place first. Both are front entries, so W2 parks on S again ahead
       of W1 and takes the next way first.
     - ordering
     - A set has at most one front entry. Decide finds, over the set compares
       of the set count, whether the set has a front entry outside its
       queue, and the write stage registers it (one flop). A request pass
       held for a buffer entry or a snoop place meanwhile parks on the set
       instead and keeps its age there.
     - ``t_order_front_pair``
   * - 64
     - A retried waiter of set S behind its head leaves the set's queue,
       because its pass goes on (for example an I/O read of a line that was
       locked as a victim). Every waiter of S counted down, those ahead of it
       too, so two waiters reached position 0 and the younger could take a
       way first.
     - ordering
     - Every leave carries the position of the entry that leaves, and only
       the waiters behind it move up. A retried waiter behind the head whose
       pass is held for a buffer entry or a snoop place keeps its place in
       the set's queue.
     - ``t_order_behind_head``
   * - 65
     - Non-inclusive build. Y waits at the head of set S, and the holder of
       way v, in both Y's class and the I/O mask, retires. An I/O write to a
       line of S that a core holds and the LLC does not wins the pipeline
       first. Its path back-invalidates the line's filter entry and took its
       LLC victim without the set-wait check, so it took v and Y parked
       again.
     - ordering
     - That path parks behind the set's waiters when it misses the LLC, as
       every other miss does.
     - ``t_order_io_write_set``
   * - 66
     - N's hit in set S needs snoops and waits for a snoop queue place while
       Z and Y1 wait on S. Z takes N's line's way, and when N has its place
       its pass misses. As the snoop queue's head it passed the set-wait
       check like the set's head and took a way ahead of Y1.
     - ordering
     - The snoop queue's head no longer passes as its set's head. With one
       front entry per set and held passes parking on their set, the two
       queues cannot keep sending each other's heads back, which was the
       reason for the exception.
     - ``t_order_snpq_head_miss``, ``t_order_snpq_set_leave``,
       ``t_held_writes``
   * - 67
     - Non-inclusive build. W1 of class 0, the oldest waiter of set S, waits
       for a writeback buffer entry outside the set's queue. Y of class 1
       misses in S, takes a way that W1 may not take, and also takes a
       filter way of S, which W1 needs as well, so it reads memory while W1
       waits.
     - ordering
     - While a front entry that is a core's request and holds no filter way
       waits, a younger request pass of the set that needs a filter way
       parks on the set, unless its entry holds a way or a filter way
       already. One bit per entry from the tracker, compared in the filter
       lock loop and carried to decide in two flops.
     - ``t_order_filter_front``, ``t_order_set_wb_leave``,
       ``t_order_set_rejoin``
   * - 68
     - Non-inclusive build. A WriteBack's only way holds dirty D, so it waits
       for a buffer entry as its set's front entry, and Z of a one-way class
       parks on the set. The pass that claims the victim writer ended the
       slot's front state, so once D was sent, Z took the clean way and the
       WriteBack parked behind Z's CompAck.
     - ordering
     - A slot stays its set's front entry from the pass that claims the
       writer to the pass that takes its way, and so holds back the ways of
       its class mask meanwhile. A slot that would claim the writer while
       another front entry of its set waits parks on the set, so a set keeps
       at most one front entry.
     - ``t_order_wb_victim_way``, ``t_order_wb_backinv``
