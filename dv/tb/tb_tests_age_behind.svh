// A waiter of a set that leaves from behind the set's oldest waiters, included inside tb_top

  localparam int BEHIND_RELEASES = 10;
  localparam int BEHIND_FILLERS = 10;
  localparam int BEHIND_SLOW_READ = 800;
  localparam int BEHIND_STORM = 30;
  localparam bit [15:0] BEHIND_FILLER_MASK = 16'hFFF0;

  int behind_rounds [2];
  int behind_reached [2];

  // Commit of the I/O read of a line since a point of the commit log
  function automatic int behind_io_commit(longint line, int first);
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == line && commit_log[i].agent == `HYL_IO_AGENT) return i;
    return -1;
  endfunction

  // Set S of one slice. Core 1 holds V in M in way 0, and in the
  // non-inclusive build ten lines of core 2 then fill V's filter set. A holds
  // way 1, the only way of class 0, behind a slow memory read. X's miss
  // back-invalidates V while core 1 sits on the SnpInv, so V stays locked.
  // W_a and then W_b park on S, and the I/O read R of V waits behind them as
  // a locked hit. A mask write while R's pass is in flight sends the pass
  // back for another one, so we write COS_MASK[3] every third cycle until
  // shortly after core 1 answers, and R leaves the queue once V is unlocked.
  // X fills way 0, so R then misses and needs no way. With hit set
  // (non-inclusive build) X fills way 2 and V's dirty data goes into way 0,
  // where R then hits. With swap set W_b takes a lower tracker entry than
  // W_a. When A retires, W_a must take way 1 before W_b.
  task automatic behind_round(int slice, int set, int release_delay, bit hit, bit swap);
    longint fillers[$];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    longint v;
    longint a;
    longint x;
    longint t;
    longint wa;
    longint wb;
    longint grants;
    longint start;
    longint released;
    longint r_arrived;
    longint r_committed;
    longint x_committed;
    longint wa_read;
    longint wb_read;
    string  what;
    bit     reached;
    int     first;
    int     first_read;
    int     at;

    what = $sformatf("slice %0d set %0d, R %s, SnpInv let go %0d cycles after R%s", slice, set,
                     hit ? "hits" : "misses", release_delay, swap ? ", W_b below W_a" : "");
    $display("%s", what);
    v  = fresh_line(slice, set);
    a  = fresh_line(slice, set);
    x  = fresh_line(slice, set);
    wa = fresh_line(slice, set);
    wb = fresh_line(slice, set);
    if (!INCLUSIVE)
      for (int k = 0; k < BEHIND_FILLERS; k++) fillers.push_back(fresh_line(slice, set));
    order_mask(1, hit ? 16'h0004 : 16'h0001);

    // V held M in way 0
    l2_cfg[1].cos = 2;
    push(1, make_op(OP_STORE, v));
    wait_idle(5000);

    // A holds way 1 behind its slow read
    first      = commit_log.size();
    first_read = order_reads.size();
    fixes_slow_read(a, BEHIND_SLOW_READ);
    push(0, make_op(OP_LOAD, a, AFTER_DROP));
    order_wait_read(a, first_read, 500);
    if (order_position(order_reads, a, first_read) < 0)
      tb_error($sformatf("%s: A sent no memory read within 500 cycles", what));

    // Filter set full behind V
    if (fillers.size() > 0) begin
      grants = l2_stat[2].grants;
      l2_cfg[2].cos = 3;
      foreach (fillers[k]) push(2, make_op(OP_LOAD, fillers[k]));
      wait_grants(2, grants + BEHIND_FILLERS, "fillers", 2000);
    end

    // X back-invalidates V
    l2_cfg[1].hold_snoops = 1'b1;
    l2_cfg[3].cos = 1;
    push(3, make_op(OP_LOAD, x, AFTER_DROP));
    start = cycle;
    while (!order_snoop_at.exists(v) && cycle - start < 1000) @(posedge clk);
    if (!order_snoop_at.exists(v))
      tb_error($sformatf("%s: core 1 was not snooped for V within 1,000 cycles of X", what));

    // W_a and W_b park, W_b in the entry of T when swap is set
    if (swap) begin
      t = fresh_line(slice, (set + (1 << (`HYL_SET_W - 1))) % (1 << `HYL_SET_W));
      grants = l2_stat[7].grants;
      l2_cfg[7].hold_compacks = 1'b1;
      push(7, make_op(OP_LOAD, t, AFTER_DROP));
      wait_grants(7, grants + 1, {what, ": T"}, 2000);
    end
    order_parks_baseline();
    push(4, make_op(OP_LOAD, wa, AFTER_DROP));
    order_park_step("W_a on its set", 1);
    if (swap) begin
      l2_cfg[7].hold_compacks = 1'b0;
      wait_cycles(40);
    end
    push(5, make_op(OP_LOAD, wb, AFTER_DROP));
    order_park_step("W_b on its set", 1);

    // R meets core 1's answer among mask writes
    u_io.read(0, addr_of(v), 1, 5);
    fork
      for (int k = 0; k < (release_delay + BEHIND_STORM) / 3; k++)
        order_mask(3, BEHIND_FILLER_MASK);
      begin
        wait_cycles(release_delay);
        released = cycle;
        l2_cfg[1].hold_snoops = 1'b0;
      end
    join

    wait_idle(20000);
    for (int c = 1; c < CORES; c++) l2_cfg[c].cos = 0;

    // Reached when R arrived while V was locked and left before W_a and W_b took a way
    at          = behind_io_commit(v, first);
    r_arrived   = (at < 0) ? -1 : commit_log[at].alloc_cycle;
    r_committed = (at < 0) ? -1 : commit_log[at].cycle;
    x_committed = order_commit_at(x, first);
    wa_read     = order_read_at(wa, first_read);
    wb_read     = order_read_at(wb, first_read);
    reached = r_arrived >= 0 && x_committed >= 0 && r_arrived < x_committed && r_committed >= 0 &&
              (wa_read < 0 || r_committed < wa_read) && (wb_read < 0 || r_committed < wb_read);
    behind_rounds[hit]++;
    if (reached) behind_reached[hit]++;
    $display("%s: R arrived %0d, core 1 released %0d, X committed %0d, R committed %0d", what,
             r_arrived, released, x_committed, r_committed);
    $display("%s: A retired %0d, memory reads W_a %0d W_b %0d, case %s", what,
             fixes_retired_at(a, first), wa_read, wb_read,
             reached ? "reached, R left while W_a and W_b waited" : "not reached");
    labels = '{"W_a", "W_b"};
    lines  = '{wa, wb};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": memory reads"}, lines, seen, lines, labels);

    for (int c = 0; c < CORES; c++) push(c, make_op(OP_FLUSH, 0, AFTER_KEEP, 1'b1));
    wait_idle(20000);
  endtask

  task automatic t_order_behind_head();
    int slice;
    int set;
    int round;

    // A's read is the longest memory response of the retirement bound
    set_memory(BEHIND_SLOW_READ, BEHIND_SLOW_READ, BEHIND_SLOW_READ, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    order_mask(0, 16'h0002);
    order_mask(2, 16'h0001);
    order_mask(3, BEHIND_FILLER_MASK);
    behind_rounds  = '{0, 0};
    behind_reached = '{0, 0};
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 2 * BEHIND_RELEASES - 1);
    round = 0;
    for (int hit = 0; hit < (INCLUSIVE ? 1 : 2); hit++) begin
      for (int k = 0; k < BEHIND_RELEASES; k++) begin
        behind_round((slice + round) % `HYL_NUM_SLICES, set + round, 4 * (k + 1), hit[0], k[0]);
        round++;
      end
    end
    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);

    $display("COVER behind_head miss_rounds=%0d miss_reached=%0d hit_rounds=%0d hit_reached=%0d",
             behind_rounds[0], behind_reached[0], behind_rounds[1], behind_reached[1]);
    for (int hit = 0; hit < 2; hit++)
      if (behind_rounds[hit] > 0 && behind_reached[hit] == 0)
        tb_error($sformatf("no round of %0d where R %s had R leave while W_a and W_b waited",
                           behind_rounds[hit], hit ? "hits" : "misses"));
    print_stats();
    final_sweep();
  endtask
