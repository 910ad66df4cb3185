// A set waiter that holds its place while it waits for a writeback buffer entry

  localparam int AGE_HOLD_AFTER_RETIRE = 400;

  task automatic age_wait_retired(longint line, int first, longint limit, output longint at);
    longint start;
    start = cycle;
    at = fixes_retired_at(line, first);
    while (at < 0 && cycle - start < limit) begin
      @(posedge clk);
      at = fixes_retired_at(line, first);
    end
  endtask

  // D is dirty in way 0 of S, and twelve dirty lines in way 2 of other sets
  // become victims of core 7's reads while AWREADY is low, so every entry is
  // held. A holds way 1 behind a slow memory read, W1 parks on S, is woken
  // into way 0 and parks for an entry, class 0 goes back to way 1, and Y of
  // class 1 parks on S. A then retires while W1 still waits for its entry.
  // W1 must take way 1 once it has the entry, ahead of Y. With fail set, A's
  // read returns SLVERR and leaves way 1 invalid, otherwise A's clean line
  // stays there.
  task automatic age_round(int slice, bit fail);
    longint dirty[$];
    longint fills[$];
    longint granted;
    longint errors;
    longint parks;
    longint d;
    longint a;
    longint w1;
    longint y;
    longint a_read_at;
    longint a_retired_at;
    longint released_at;
    string  what;
    bit     used[int];
    int     set;
    int     other;
    int     first;
    int     first_fill;
    int     first_read;
    int     first_write;

    set  = $urandom_range((1 << `HYL_SET_W) - 1);
    what = $sformatf("slice %0d set %0d, A's read %s", slice, set, fail ? "failing" : "clean");
    $display("%s", what);

    // Dirty lines
    order_mask(0, 16'h0001);
    d = fresh_line(slice, set);
    order_dirty(1, 0, d);
    order_mask(2, 16'h0004);
    used[set] = 1'b1;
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
    order_mask(1, 16'h0002);

    // Every writeback buffer entry held
    first_write = order_writes.size();
    first_fill  = commit_log.size();
    fixes_hold_awready(1'b1);
    order_parks_baseline();
    granted = l2_stat[7].grants;
    l2_cfg[7].cos = 2;
    foreach (fills[k]) push(7, make_op(OP_LOAD, fills[k], AFTER_DROP));
    wait_cycles(600);
    read_event(EVT_PARK, parks);
    $display("%s: core 7's reads with AWREADY low: %0d granted, %0d parks", what,
             l2_stat[7].grants - granted, parks - order_parks);

    // A holds way 1
    order_mask(0, 16'h0002);
    a  = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    y  = fresh_line(slice, set);
    fixes_slow_read(a, FIXES_SLOW_READ);
    if (fail) fail_next_read(a);
    errors     = l2_stat[3].err_grants;
    first      = commit_log.size();
    first_read = order_reads.size();
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    order_wait_read(a, first_read, 500);
    a_read_at = order_read_at(a, first_read);
    if (a_read_at < 0) tb_error($sformatf("%s: A sent no memory read within 500 cycles", what));

    // W1 on S, then on an entry
    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);
    order_mask(0, 16'h0001);
    order_park_step("W1 on a writeback buffer entry", 1);
    order_mask(0, 16'h0002);

    // Y on S
    l2_cfg[6].cos = 1;
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    order_park_step("Y on its set", 1);

    // A retires while W1 still waits
    age_wait_retired(a, first, FIXES_SLOW_READ + 1000, a_retired_at);
    if (a_retired_at < 0)
      tb_error($sformatf("%s: A (read sent at %0d) had not retired by cycle %0d", what, a_read_at,
                         cycle));
    if (fail && l2_stat[3].err_grants != errors + 1)
      tb_error($sformatf("%s: core 3 counts %0d grants with err for A, expected 1", what,
                         l2_stat[3].err_grants - errors));
    wait_cycles(AGE_HOLD_AFTER_RETIRE);
    if (order_position(order_reads, y, first_read) >= 0)
      tb_error($sformatf("%s: Y read memory at cycle %0d, %0d cycles after A retired, %s", what,
                         order_read_at(y, first_read), order_read_at(y, first_read) - a_retired_at,
                         "while the older W1 still waited for a writeback buffer entry"));
    if (order_position(order_reads, w1, first_read) >= 0)
      tb_error($sformatf("%s: W1 read memory at cycle %0d, though every entry was held", what,
                         order_read_at(w1, first_read)));

    // Entries come free
    released_at = cycle;
    fixes_hold_awready(1'b0);
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    $display("%s: A granted at %0d, retired at %0d, AWREADY high at %0d", what,
             order_commit_at(a, first), a_retired_at, released_at);
    $display("%s: memory reads of W1 at %0d and of Y at %0d", what, order_read_at(w1, first_read),
             order_read_at(y, first_read));
    order_expect_w1_y(what, w1, y, first, first_read, 1'b1);

    // Class 0 held way 1 only once W1 had its entry, so D stays in way 0
    if (order_position(order_writes, d, first_write) >= 0)
      tb_error($sformatf("%s: D was written to memory at cycle %0d, so W1 took way 0 %s", what,
                         order_write_cycles[order_position(order_writes, d, first_write)],
                         "after COS_MASK[0] had left it only way 1"));
    foreach (fills[k])
      if (order_commit_at(fills[k], first_fill) < 0)
        tb_error($sformatf("%s: core 7's read %0h never committed", what, fills[k]));
    foreach (dirty[k])
      if (order_position(order_writes, dirty[k], first_write) < 0)
        tb_error($sformatf("%s: dirty victim %0h of core 7's read %0h never reached memory", what,
                           dirty[k], fills[k]));
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
  endtask

  // The failing read in both builds, and in the non-inclusive build also the
  // clean one, in another slice
  task automatic t_order_front_age();
    int slice;

    set_memory(FIXES_SLOW_READ, FIXES_SLOW_READ, FIXES_SLOW_READ, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    slice = $urandom_range(7);
    age_round(slice, 1'b1);
    if (!INCLUSIVE) age_round((slice + 1 + $urandom_range(6)) % 8, 1'b0);
    queue_watch_on = 1'b0;
    print_stats();
    final_sweep();
  endtask
