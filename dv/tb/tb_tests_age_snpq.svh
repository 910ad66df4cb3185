// A hit held for a snoop queue place that comes back as a miss, included inside tb_top

  localparam int SNPQ_ROUNDS = 8;
  localparam int SNPQ_QUEUED = 5;
  localparam int SNPQ_SHIFTS [SNPQ_ROUNDS] = '{-40, -3, -2, -1, 0, 1, 2, 24};
  localparam int SNPQ_NEAR = 2;

  int snpq_rounds;
  int snpq_reached;

  // A snoop queue place comes free when the second of core 0's snoops leaves
  function automatic longint snpq_place_freed(longint queued[SNPQ_QUEUED]);
    longint times[$];
    foreach (queued[j])
      if (order_snoop_at.exists(queued[j])) times.push_back(order_snoop_at[queued[j]]);
    times.sort();
    return (times.size() > 1) ? times[1] : -1;
  endfunction

  // Set S of one slice. L sits in way 0, the only way of class 1, with a
  // filter entry of cores 1 and 2, which both dropped it silently.
  // A holds way 1, the only way of class 0, behind its CompAck, and Z and
  // then Y1 park on S. Core 0 sits on one snoop while four more jobs fill
  // the snoop queue, so N's ReadUnique of L, a hit that must snoop cores 1
  // and 2, parks for a place. A mask write then gives class 0 way 0 alone,
  // so Z evicts L there and Y1 parks again. Z's CompAck and core 0's snoops
  // are let go shift cycles apart, so that in some rounds N gets its place
  // just as Z retires. Once N has its place L misses, and N must not take
  // way 0 ahead of Y1.
  task automatic snpq_round(int slice, int set, int shift, longint queued[SNPQ_QUEUED]);
    longint grants[CORES];
    longint lines[$];
    longint seen[$];
    longint committed[$];
    string  labels[$];
    string  what;
    longint l;
    longint a;
    longint z;
    longint y1;
    longint acks_at;
    longint snoops_at;
    longint z_retired;
    longint freed;
    longint y1_read;
    longint n_read;
    int     senders[SNPQ_QUEUED];
    int     snooped;
    int     first;
    int     first_read;
    bit     reached;

    senders = '{1, 2, 7, 1, 2};
    what = $sformatf("slice %0d set %0d, core 0 let go %0d cycles after Z's CompAck", slice, set,
                     shift);
    $display("%s", what);
    l  = fresh_line(slice, set);
    a  = fresh_line(slice, set);
    z  = fresh_line(slice, set);
    y1 = fresh_line(slice, set);

    // L in way 0, shared by cores 1 and 2 and dropped
    order_mask(0, 16'h0002);
    order_mask(1, 16'h0001);
    l2_cfg[1].cos = 1;
    l2_cfg[2].cos = 1;
    push(1, make_op(OP_LOAD, l));
    wait_idle(5000);
    push(2, make_op(OP_LOAD, l));
    wait_idle(5000);
    push(1, make_op(OP_EVICT, l));
    push(2, make_op(OP_EVICT, l));
    wait_idle(5000);
    l2_cfg[1].cos = 0;
    l2_cfg[2].cos = 0;

    // A holds way 1
    order_grants(grants);
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, {what, ": A"}, 2000);
    first      = commit_log.size();
    first_read = order_reads.size();

    // Z and Y1 on S
    order_parks_baseline();
    push(4, make_op(OP_LOAD, z, AFTER_DROP));
    order_park_step("Z on its set", 1);
    push(5, make_op(OP_LOAD, y1, AFTER_DROP));
    order_park_step("Y1 on its set", 1);

    // Snoop queue full
    l2_cfg[0].hold_snoops = 1'b1;
    foreach (queued[j]) push(senders[j], make_op(OP_LOAD, queued[j], AFTER_DROP));
    snooped = 0;
    for (int k = 0; k < 1000 && snooped == 0; k++) begin
      @(posedge clk);
      foreach (queued[j]) if (order_snoop_at.exists(queued[j])) snooped++;
    end
    wait_cycles(60);
    snooped = 0;
    foreach (queued[j]) if (order_snoop_at.exists(queued[j])) snooped++;
    if (snooped != 1)
      tb_error($sformatf("%s: %0d snoops reached core 0, which takes one", what, snooped));

    // N held for a snoop place
    order_parks_baseline();
    push(6, make_op(OP_STORE, l, AFTER_DROP));
    order_park_step("N on a snoop queue place", 1);

    // Z evicts L from way 0 and holds it behind its CompAck
    order_grants(grants);
    l2_cfg[4].hold_compacks = 1'b1;
    order_mask(0, 16'h0001);
    order_park_step("Y1 again on its set", 1);
    wait_grants(4, grants[4] + 1, {what, ": Z"}, 2000);
    wait_cycles(20);
    if (order_position(order_reads, y1, first_read) >= 0 ||
        order_position(order_reads, l, first_read) >= 0)
      tb_error($sformatf("%s: Y1 read memory at %0d and N at %0d while Z held way 0", what,
                         order_read_at(y1, first_read), order_read_at(l, first_read)));

    // Z retires and a snoop place comes free, shift cycles apart
    if (shift < 0) begin
      snoops_at = cycle;
      l2_cfg[0].hold_snoops = 1'b0;
      wait_cycles(-shift);
      acks_at = cycle;
      l2_cfg[4].hold_compacks = 1'b0;
    end else begin
      acks_at = cycle;
      l2_cfg[4].hold_compacks = 1'b0;
      wait_cycles(shift);
      snoops_at = cycle;
      l2_cfg[0].hold_snoops = 1'b0;
    end
    wait_cycles(400);
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);

    // Reached when the place came free within SNPQ_NEAR cycles of Z's retirement
    z_retired = fixes_retired_at(z, first);
    freed     = snpq_place_freed(queued);
    y1_read   = order_read_at(y1, first_read);
    n_read    = order_read_at(l, first_read);
    reached   = z_retired >= 0 && freed >= 0 && freed >= z_retired - SNPQ_NEAR &&
                freed <= z_retired + SNPQ_NEAR;
    snpq_rounds++;
    if (reached) snpq_reached++;
    $display("%s: CompAck let go %0d, snoops %0d, Z retired %0d, place freed %0d, %s", what,
             acks_at, snoops_at, z_retired, freed,
             reached ? "reached, N woken as Z retired" : "not reached");
    $display("%s: memory reads Z %0d Y1 %0d N %0d, commits Y1 %0d N %0d", what,
             order_read_at(z, first_read), y1_read, n_read, order_commit_at(y1, first),
             order_commit_at(l, first));
    labels = '{"Y1", "N"};
    lines  = '{y1, l};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": memory reads"}, lines, seen, lines, labels);
    order_committed(lines, first, committed);
    order_among(committed, 0, lines, seen);
    order_expect({what, ": first commits"}, lines, seen, lines, labels);
  endtask

  task automatic t_order_snpq_head_miss();
    longint queued[SNPQ_ROUNDS][SNPQ_QUEUED];
    int     slice;
    int     set;
    int     other;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    l2_cfg[0].snp_depth = 1;
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error({"an inclusive victim with holders needs a snoop place, so Z queues behind N ",
                "and this test needs the non-inclusive build"});
      return;
    end
    queue_watch_begin();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 2 * SNPQ_ROUNDS - 1);

    // Lines of core 0 in other sets of the slice, snooped to fill the queue
    for (int r = 0; r < SNPQ_ROUNDS; r++) begin
      for (int j = 0; j < SNPQ_QUEUED; j++) begin
        other = (set + 2 * SNPQ_ROUNDS + $urandom_range((1 << `HYL_SET_W) - 2 * SNPQ_ROUNDS - 1)) %
                (1 << `HYL_SET_W);
        queued[r][j] = fresh_line(slice, other);
        push(0, make_op(OP_LOAD, queued[r][j]));
      end
    end
    wait_idle(20000);

    snpq_rounds  = 0;
    snpq_reached = 0;
    for (int r = 0; r < SNPQ_ROUNDS; r++) snpq_round(slice, set + 2 * r, SNPQ_SHIFTS[r], queued[r]);
    queue_watch_on = 1'b0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);

    $display("COVER snpq_head_miss rounds=%0d reached=%0d", snpq_rounds, snpq_reached);
    if (snpq_reached == 0)
      tb_error($sformatf("no round of %0d had a snoop place come free within %0d cycles of %s",
                         snpq_rounds, SNPQ_NEAR, "Z's retirement"));
    print_stats();
    final_sweep();
  endtask
