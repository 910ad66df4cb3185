Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported faults they could show.
The first twelve rows come from that review and the last five from a second
one. A test named here is a ``make test`` case. Model runs
are ``make model`` runs, and the superseded rule that each one replays is
listed in the models document.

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
       the rule. The message model has one line and no credits, so it does not
       cover this case.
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
       ``tb_maint_walker``. Not in the models.
