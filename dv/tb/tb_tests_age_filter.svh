// A filter way of a set kept for the older waiter that left for a writeback buffer entry

  localparam int FILTER_ROUNDS = 3;
  localparam int FILTER_HOLD = 300;

  int filter_reached;

  // Set S of one slice in the non-inclusive build. D is dirty in way 0, the
  // only way of class 0, and twelve dirty lines in way 2 of other sets become
  // victims of core 7's reads while AWREADY is low, so every writeback buffer
  // entry is held. W1 of class 0 misses in S, finds D and parks for an entry
  // while S has no other waiter. Y of class 1 misses in S gap cycles later,
  // and way 1 is empty. Neither line has a filter entry, so both need a
  // filter way of S, and W1 may take any free one. Y must therefore not take
  // its ways while W1 waits. W1 can read memory only after AWREADY rises,
  // and Y neither reads memory nor gets data before W1 has read memory.
  task automatic filter_front_round(int slice, int set, int gap);
    longint dirty[$];
    longint fills[$];
    longint granted;
    longint parks;
    longint d;
    longint w1;
    longint y;
    longint w1_sent;
    longint w1_parked;
    longint y_sent;
    longint y_parks;
    longint released_at;
    longint w1_read;
    longint y_read;
    longint y_commit;
    string  what;
    bit     used[int];
    bit     reached;
    int     other;
    int     first;
    int     first_read;
    int     first_write;

    what = $sformatf("slice %0d set %0d, Y sent %0d cycles after W1 parked", slice, set, gap);
    $display("%s", what);

    // D dirty in way 0 of S
    order_mask(0, 16'h0001);
    d  = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    y  = fresh_line(slice, set);
    order_dirty(1, 0, d);

    // Twelve dirty lines in way 2 of other sets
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

    // Every writeback buffer entry held behind a low AWREADY
    first_write = order_writes.size();
    fixes_hold_awready(1'b1);
    order_parks_baseline();
    granted = l2_stat[7].grants;
    l2_cfg[7].cos = 2;
    foreach (fills[k]) push(7, make_op(OP_LOAD, fills[k], AFTER_DROP));
    wait_cycles(600);
    read_event(EVT_PARK, parks);
    $display("%s: core 7's reads with AWREADY low: %0d granted, %0d parks", what,
             l2_stat[7].grants - granted, parks - order_parks);

    // W1 parks for an entry
    first      = commit_log.size();
    first_read = order_reads.size();
    order_parks_baseline();
    w1_sent = cycle;
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on a writeback buffer entry", 1);
    w1_parked = cycle;

    // Y while W1 waits
    wait_cycles(gap);
    reached = order_position(order_reads, w1, first_read) < 0;
    order_parks_baseline();
    granted = l2_stat[6].grants;
    y_sent  = cycle;
    l2_cfg[6].cos = 1;
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    pair_park_window({what, ": Y on its set"}, FILTER_HOLD, y_parks);
    if (order_position(order_reads, y, first_read) >= 0)
      tb_error($sformatf("%s: Y read memory at cycle %0d, %0d cycles after it was sent, %s", what,
                         order_read_at(y, first_read), order_read_at(y, first_read) - y_sent,
                         "while the older W1 waited for a writeback buffer entry"));
    if (l2_stat[6].grants != granted)
      tb_error($sformatf("%s: core 6 got Y's data (commit at cycle %0d) while the older W1 waited",
                         what, order_commit_at(y, first)));
    if (order_position(order_reads, w1, first_read) >= 0)
      tb_error($sformatf("%s: W1 read memory at cycle %0d, though every entry was held", what,
                         order_read_at(w1, first_read)));

    // Entries come free
    released_at = cycle;
    fixes_hold_awready(1'b0);
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    w1_read  = order_read_at(w1, first_read);
    y_read   = order_read_at(y, first_read);
    y_commit = order_commit_at(y, first);
    if (reached) filter_reached++;
    $display("%s: W1 sent at %0d and parked by %0d, Y sent at %0d, AWREADY high at %0d", what,
             w1_sent, w1_parked, y_sent, released_at);
    $display("%s: memory reads W1 %0d Y %0d, Y committed at %0d, case %s", what, w1_read, y_read,
             y_commit, reached ? "reached, Y sent while W1 waited" : "not reached");
    if (w1_read >= 0 && w1_read < released_at)
      tb_error($sformatf("%s: W1 read memory at cycle %0d, before AWREADY rose at %0d", what,
                         w1_read, released_at));
    order_expect_w1_y(what, w1, y, first, first_read, 1'b0);

    foreach (dirty[k])
      if (order_position(order_writes, dirty[k], first_write) < 0)
        tb_error($sformatf("%s: dirty victim %0h of core 7's read %0h never reached memory", what,
                           dirty[k], fills[k]));
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
  endtask

  // Three slices, with Y sent at once, soon and late
  task automatic t_order_filter_front();
    int slice;
    int gaps[FILTER_ROUNDS];

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error("the inclusive build has no filter ways, so the test needs the non-inclusive build");
      return;
    end
    queue_watch_begin();
    filter_reached = 0;
    gaps  = '{0, 40, 160};
    slice = $urandom_range(7);
    for (int k = 0; k < FILTER_ROUNDS; k++)
      filter_front_round((slice + 3 * k) % `HYL_NUM_SLICES, $urandom_range((1 << `HYL_SET_W) - 1),
                         gaps[k]);
    queue_watch_on = 1'b0;

    $display("COVER filter_front rounds=%0d reached=%0d", FILTER_ROUNDS, filter_reached);
    if (filter_reached < 2)
      tb_error($sformatf("Y was sent while W1 waited in %0d of %0d rounds", filter_reached,
                         FILTER_ROUNDS));
    print_stats();
    final_sweep();
  endtask
