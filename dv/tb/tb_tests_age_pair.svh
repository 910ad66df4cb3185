// Two waiters of one set that come back to it in the opposite order of their age

  // Every change of the PARK count over a window, with no count required
  task automatic pair_park_window(string what, longint window, output longint added);
    longint value;
    longint last;
    longint start;
    start = cycle;
    last  = order_parks;
    while (cycle - start < window) begin
      read_event(EVT_PARK, value);
      if (value != last)
        $display("%s: PARK count +%0d at cycle %0d", what, value - order_parks, cycle);
      last = value;
    end
    added = last - order_parks;
    order_parks = last;
    $display("%s: %0d parks by cycle %0d", what, added, cycle);
  endtask

  // A line of S in the LLC, shared by cores 6 and 7 so that it is never dirty
  task automatic pair_share(longint line);
    l2_cfg[6].cos = 3;
    l2_cfg[7].cos = 3;
    push(7, make_op(OP_LOAD, line));
    wait_idle(5000);
    push(6, make_op(OP_LOAD, line));
    wait_idle(5000);
    l2_cfg[6].cos = 0;
    l2_cfg[7].cos = 0;
  endtask

  // W1 (class 0) and W2 (class 1) park on set S behind A, which holds way 2
  // behind its CompAck. Every writeback buffer entry is held behind a low
  // AWREADY, and core 0 sits on one snoop while four more jobs fill the
  // snoop queue. A mask write wakes W1 into way 0, whose dirty line D needs
  // an entry, and W2 may then be woken into way 1 with a victim to
  // back-invalidate. Cores 6 and 7 share every such victim, so none can be
  // dirty and none needs an entry. In the inclusive build the victim is V in
  // way 1. In the other build way 1 is empty and the filter set is full: nine
  // shared lines (V first), W1's line, which only the filter still records
  // for core 4, a line M that pushed it out of the LLC, and A. W1 then hits
  // the filter and needs no filter victim, while W2 must take one. Both
  // classes are then moved to way 2, and the snoop queue drains before the
  // entries do, so W2 finds no way and parks on S again before W1 does. When
  // A retires, W1 must take way 2 first.
  task automatic t_order_front_pair();
    longint dirty[$];
    longint fills[$];
    longint shared[$];
    longint held[5];
    longint grants[CORES];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    string  what;
    longint d;
    longint v;
    longint m;
    longint a;
    longint w1;
    longint w2;
    longint start;
    longint parks;
    longint w1_left;
    longint w2_back;
    longint w1_back;
    longint woken_at;
    longint snoops_at;
    longint writes_at;
    longint freed_at;
    bit     used[int];
    int     senders[5];
    int     slice;
    int     set;
    int     other;
    int     snooped;
    int     first;
    int     first_a;
    int     first_read;
    int     first_write;

    // The slow memory only sets the watchdog and queue bounds, since A is
    // held by its CompAck for a few thousand cycles
    set_memory(FIXES_SLOW_READ, FIXES_SLOW_READ, FIXES_SLOW_READ, 100, 0, 0);
    l2_cfg[0].snp_depth = 1;
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    what  = $sformatf("slice %0d set %0d", slice, set);
    $display("%s", what);
    used[set] = 1'b1;

    // D dirty in way 0 of S
    order_mask(3, 16'h0001);
    d = fresh_line(slice, set);
    order_dirty(1, 3, d);
    a  = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    w2 = fresh_line(slice, set);

    // V, and in the non-inclusive build a full filter set
    if (INCLUSIVE) begin
      order_mask(3, 16'h0002);
      v = fresh_line(slice, set);
      pair_share(v);
    end else begin
      order_mask(3, 16'hFFF0);
      for (int k = 0; k < `HYL_FILTER_WAYS - 3; k++) begin
        shared.push_back(fresh_line(slice, set));
        pair_share(shared[k]);
      end
      v = shared[0];
      order_mask(3, 16'h0008);
      l2_cfg[4].cos = 3;
      push(4, make_op(OP_LOAD, w1, AFTER_DROP));
      wait_idle(5000);
      l2_cfg[4].cos = 0;
      m = fresh_line(slice, set);
      pair_share(m);
    end
    // Only a back-invalidation of V may show from here on
    order_snoop_at.delete(v);

    // Dirty lines in way 15 of twelve other sets, and core 0's lines
    order_mask(2, 16'h8000);
    for (int k = 0; k < FIXES_DIRTY_SETS; k++) begin
      do other = $urandom_range((1 << `HYL_SET_W) - 1); while (used.exists(other));
      used[other] = 1'b1;
      dirty.push_back(fresh_line(slice, other));
      fills.push_back(fresh_line(slice, other));
    end
    l2_cfg[1].cos = 2;
    foreach (dirty[k]) push(1, make_op(OP_STORE, dirty[k], AFTER_EVICT));
    wait_idle(5000);
    l2_cfg[1].cos = 0;
    foreach (held[j]) begin
      do other = $urandom_range((1 << `HYL_SET_W) - 1); while (used.exists(other));
      used[other] = 1'b1;
      held[j] = fresh_line(slice, other);
      push(0, make_op(OP_LOAD, held[j]));
    end
    wait_idle(10000);

    // Every writeback buffer entry held behind a low AWREADY
    first_write = order_writes.size();
    fixes_hold_awready(1'b1);
    order_parks_baseline();
    order_grants(grants);
    l2_cfg[7].cos = 2;
    foreach (fills[k]) push(7, make_op(OP_LOAD, fills[k], AFTER_DROP));
    wait_cycles(600);
    read_event(EVT_PARK, parks);
    $display("%s: core 7's reads with AWREADY low: %0d granted, %0d parks", what,
             l2_stat[7].grants - grants[7], parks - order_parks);

    // A holds way 2, the only way of classes 0 and 1
    order_mask(0, 16'h0004);
    order_mask(1, 16'h0004);
    order_grants(grants);
    first_a = commit_log.size();
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, "A", 2000);
    first      = commit_log.size();
    first_read = order_reads.size();

    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);
    l2_cfg[5].cos = 1;
    push(5, make_op(OP_LOAD, w2, AFTER_DROP));
    order_park_step("W2 on its set", 1);

    // Snoop queue full
    l2_cfg[0].hold_snoops = 1'b1;
    senders = '{1, 2, 6, 1, 2};
    foreach (held[j]) push(senders[j], make_op(OP_LOAD, held[j], AFTER_DROP));
    start   = cycle;
    snooped = 0;
    while (snooped == 0 && cycle - start < 1000) begin
      @(posedge clk);
      foreach (held[j]) if (order_snoop_at.exists(held[j])) snooped++;
    end
    wait_cycles(60);
    snooped = 0;
    foreach (held[j]) if (order_snoop_at.exists(held[j])) snooped++;
    if (snooped != 1)
      tb_error($sformatf("%s: %0d snoops reached core 0, which takes one", what, snooped));

    // Way 1 opens to class 1, which wakes only W1
    order_parks_baseline();
    order_mask(1, 16'h0002);
    pair_park_window("W1 woken by the class 1 mask", 100, parks);

    // W1 woken into way 0, and W2 may follow it into way 1
    woken_at = cycle;
    order_mask(0, 16'h0001);
    pair_park_window("W1 woken into way 0", 200, w1_left);
    if (w1_left == 0)
      tb_error($sformatf("%s: no park within 200 cycles of the mask write at %0d, %s", what,
                         woken_at, "though W1's way 0 needs an entry and none is free"));

    // Both classes back to way 2 while neither waiter is on S
    order_mask(0, 16'h0004);
    order_mask(1, 16'h0004);
    pair_park_window("masks moved to way 2", 100, parks);

    // Snoop places come free first, so W2 comes back first
    snoops_at = cycle;
    l2_cfg[0].hold_snoops = 1'b0;
    pair_park_window("snoop places free", 300, w2_back);

    // Then the entries
    writes_at = cycle;
    fixes_hold_awready(1'b0);
    pair_park_window("entries free", 600, w1_back);
    foreach (dirty[k])
      if (order_position(order_writes, dirty[k], first_write) < 0)
        tb_error($sformatf("%s: dirty victim %0h of core 7's read %0h not written by cycle %0d",
                           what, dirty[k], fills[k], cycle));
    if (order_position(order_reads, w1, first_read) >= 0)
      $display("%s: W1 read memory at cycle %0d, before A let way 2 go", what,
               order_read_at(w1, first_read));
    if (order_position(order_reads, w2, first_read) >= 0)
      $display("%s: W2 read memory at cycle %0d, before A let way 2 go", what,
               order_read_at(w2, first_read));

    // A retires, and way 2 comes free for both
    freed_at = cycle;
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    $display("%s: W1 woken at %0d, snoops answered from %0d, AWREADY high from %0d, A released at %0d",
             what, woken_at, snoops_at, writes_at, freed_at);
    $display("%s: parks after the wake %0d, with the snoop places %0d, with the entries %0d", what,
             w1_left, w2_back, w1_back);
    $display("%s: first snoop of V at %0d, A retired at %0d", what,
             order_snoop_at.exists(v) ? order_snoop_at[v] : -1, fixes_retired_at(a, first_a));
    $display("%s: arrivals W1 %0d W2 %0d, memory reads W1 %0d W2 %0d, commits W1 %0d W2 %0d",
             what, order_taken_at(w1, first), order_taken_at(w2, first),
             order_read_at(w1, first_read), order_read_at(w2, first_read),
             order_commit_at(w1, first), order_commit_at(w2, first));
    labels = '{"W1", "W2"};
    lines  = '{w1, w2};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": memory reads"}, lines, seen, lines, labels);
    order_committed(lines, first, seen);
    order_expect({what, ": commits"}, lines, seen, lines, labels);

    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    print_stats();
    final_sweep();
  endtask
