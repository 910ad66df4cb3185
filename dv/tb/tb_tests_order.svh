// Waiting order for ways, writeback buffer entries and snoop queue places, included inside tb_top

  localparam int ORDER_SETS = 5;
  localparam int ORDER_WB_SETS = 4;
  localparam int ORDER_SNOOP_ROUNDS = 4;
  localparam int ORDER_MEMORY_LATENCY = 40;

  // Memory reads and writes in handshake order, and every retirement

  longint order_reads  [$];
  longint order_read_cycles [$];
  longint order_writes [$];
  longint order_write_cycles [$];

  typedef struct {
    int     slice;
    int     entry;
    longint cycle;
  } order_retire_t;

  order_retire_t order_retires [$];
  longint order_snoop_at [longint];
  longint order_parks;

  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < PORTS; p++) begin
        if (mem_arvalid[p] && mem_arready[p]) begin
          order_reads.push_back(longint'(mem_araddr[p*`HYL_PA_W+6+:`HYL_LINE_W]));
          order_read_cycles.push_back(cycle);
        end
        if (mem_awvalid[p] && mem_awready[p]) begin
          order_writes.push_back(longint'(mem_awaddr[p*`HYL_PA_W+6+:`HYL_LINE_W]));
          order_write_cycles.push_back(cycle);
        end
      end
      for (int c = 0; c < CORES; c++) begin
        bit [`HYL_SNP_W-1:0] snoop;
        longint line;
        snoop = core_snp_flit[c*`HYL_SNP_W+:`HYL_SNP_W];
        line  = longint'(snoop[`HYL_SNP_LINE]);
        if (core_snp_valid[c] && !order_snoop_at.exists(line)) order_snoop_at[line] = cycle;
      end
    end
  end

  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_order_retire
    always @(posedge clk) begin
      if (!rst && dut.g_slice[s].u_slice.retire_valid) begin
        order_retire_t record;
        record.slice = s;
        record.entry = int'(dut.g_slice[s].u_slice.retire_entry);
        record.cycle = cycle;
        order_retires.push_back(record);
      end
    end
  end

  // Lookups

  function automatic int order_position(longint order[$], longint line, int first = 0);
    for (int i = first; i < order.size(); i++) if (order[i] == line) return i;
    return -1;
  endfunction

  function automatic string order_label(longint line, longint lines[$], string labels[$]);
    foreach (lines[k]) if (lines[k] == line) return labels[k];
    return $sformatf("%0h", line);
  endfunction

  function automatic string order_text(longint order[$], longint lines[$], string labels[$]);
    string text;
    text = "";
    foreach (order[k]) text = {text, (k > 0) ? " " : "", order_label(order[k], lines, labels)};
    return text;
  endfunction

  // The given lines in the order of their commits, one entry per commit
  function automatic void order_committed(longint lines[$], int first, ref longint seen[$]);
    seen.delete();
    for (int i = first; i < commit_log.size(); i++)
      if (line_in(commit_log[i].line, lines, 0)) seen.push_back(commit_log[i].line);
  endfunction

  // The given lines in the order of an event list, from a start index
  function automatic void order_among(longint order[$], int first, longint lines[$],
                                      ref longint seen[$]);
    seen.delete();
    for (int i = first; i < order.size(); i++)
      if (line_in(order[i], lines, 0) && !line_in(order[i], seen, 0)) seen.push_back(order[i]);
  endfunction

  function automatic void order_expect(string what, longint expected[$], longint seen[$],
                                       longint lines[$], string labels[$]);
    bit same;
    same = expected.size() == seen.size();
    foreach (expected[k]) if (same && expected[k] != seen[k]) same = 1'b0;
    $display("%s: expected %s, seen %s", what, order_text(expected, lines, labels),
             order_text(seen, lines, labels));
    if (!same)
      tb_error($sformatf("%s out of order: expected %s, seen %s", what,
                         order_text(expected, lines, labels), order_text(seen, lines, labels)));
  endfunction

  // Cycles from the retirement of an entry to the allocation of a later one
  function automatic longint order_after_retire(longint held, longint later, int first);
    int slice;
    int entry;
    longint committed;
    longint taken;
    slice = -1;
    taken = -1;
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].line == held && slice < 0) begin
        slice     = commit_log[i].slice;
        entry     = commit_log[i].entry;
        committed = commit_log[i].cycle;
      end
      if (commit_log[i].line == later) taken = commit_log[i].alloc_cycle;
    end
    if (slice < 0 || taken < 0) return 0;
    foreach (order_retires[k])
      if (order_retires[k].slice == slice && order_retires[k].entry == entry &&
          order_retires[k].cycle >= committed)
        return taken - order_retires[k].cycle;
    return 0;
  endfunction

  function automatic longint order_taken_at(longint line, int first);
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == line) return commit_log[i].alloc_cycle;
    return -1;
  endfunction

  // PARK events, which establish the age of each waiter

  task automatic order_parks_baseline();
    read_event(EVT_PARK, order_parks);
  endtask

  task automatic order_expect_parks(string what, int count);
    longint value;
    longint start;
    order_parks += count;
    start = cycle;
    read_event(EVT_PARK, value);
    while (value < order_parks && cycle - start < 600) begin
      wait_cycles(4);
      read_event(EVT_PARK, value);
    end
    if (value < order_parks)
      tb_error($sformatf("%s: PARK counts %0d, expected %0d", what, value, order_parks));
    else if (value > order_parks)
      $display("%s: PARK counts %0d, %0d more than expected", what, value, value - order_parks);
    order_parks = value;
  endtask

  task automatic order_mask(int cos, bit [15:0] mask);
    apb_write(REG_COS_MASK + 12'(4 * cos), {16'h0, mask});
  endtask

  function automatic void order_hold_acks(int first_core, int count, bit hold);
    for (int c = first_core; c < first_core + count; c++) l2_cfg[c].hold_compacks = hold;
  endfunction

  task automatic order_wait_grants(int first_core, int count, longint earlier[CORES], string what);
    for (int c = first_core; c < first_core + count; c++) wait_grants(c, earlier[c] + 1, what, 2000);
  endtask

  function automatic void order_grants(ref longint grants[CORES]);
    for (int c = 0; c < CORES; c++) grants[c] = l2_stat[c].grants;
  endfunction

  // Ways of a contended set. One set per slice, class 0 allowed way 0 only.
  // A holds the way behind its CompAck, W1 and then W2 park, and a younger
  // miss Y is sent when A's CompAck is released, a different number of
  // cycles later in every set. With mixed classes Y may also take way 1,
  // which B holds until W2 has taken way 0. With an I/O write, whose mask
  // is way 0 too, the write V parks between W1 and W2.
  task automatic order_set_round(int shift, bit mixed, bit io);
    longint a[ORDER_SETS];
    longint b[ORDER_SETS];
    longint v[ORDER_SETS];
    longint w1[ORDER_SETS];
    longint w2[ORDER_SETS];
    longint y[ORDER_SETS];
    longint grants[CORES];
    longint expected[$];
    longint seen[$];
    longint lines[$];
    string  labels[$];
    string  what;
    longint start;
    int     set;
    int     first;
    int     first_read;
    bit     taken;

    order_mask(0, 16'h0001);
    order_mask(1, 16'h0003);
    order_mask(2, 16'h0002);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    l2_cfg[7].cos = 2;
    for (int k = 0; k < ORDER_SETS; k++) begin
      set   = $urandom_range((1 << `HYL_SET_W) - 1);
      a[k]  = fresh_line(k, set);
      b[k]  = fresh_line(k, set);
      v[k]  = fresh_line(k, set);
      w1[k] = fresh_line(k, set);
      w2[k] = fresh_line(k, set);
      y[k]  = fresh_line(k, set);
    end
    first      = commit_log.size();
    first_read = order_reads.size();

    // Way 0 held by A, way 1 by B
    order_grants(grants);
    order_hold_acks(0, ORDER_SETS, 1'b1);
    for (int k = 0; k < ORDER_SETS; k++) push(k, make_op(OP_LOAD, a[k], AFTER_DROP));
    order_wait_grants(0, ORDER_SETS, grants, "A");
    if (mixed) begin
      l2_cfg[7].hold_compacks = 1'b1;
      for (int k = 0; k < ORDER_SETS; k++) push(7, make_op(OP_LOAD, b[k], AFTER_DROP));
      wait_grants(7, grants[7] + ORDER_SETS, "B", 2000);
    end

    // W1 parks in every set before W2 is sent
    order_parks_baseline();
    for (int k = 0; k < ORDER_SETS; k++) push(5, make_op(OP_LOAD, w1[k], AFTER_DROP));
    order_expect_parks("W1", ORDER_SETS);
    if (io) begin
      apb_write(REG_IO_MASK, 32'h0001);
      for (int k = 0; k < ORDER_SETS; k++) u_io.write(k, addr_of(v[k]), 1, 5);
      order_expect_parks("V", ORDER_SETS);
    end
    for (int k = 0; k < ORDER_SETS; k++) push(6, make_op(OP_LOAD, w2[k], AFTER_DROP));
    order_expect_parks("W2", ORDER_SETS);

    // Y of set k leaves shift + k cycles after the release, from the next set's A core
    if (mixed) for (int k = 0; k < ORDER_SETS; k++) l2_cfg[k].cos = 1;
    for (int k = 0; k < ORDER_SETS; k++) begin
      push((k + 1) % ORDER_SETS, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, shift + k));
      push((k + 1) % ORDER_SETS, make_op(OP_LOAD, y[k], AFTER_DROP));
    end
    order_hold_acks(0, ORDER_SETS, 1'b0);

    if (mixed) begin
      start = cycle;
      taken = 1'b0;
      while (!taken && cycle - start < 2000) begin
        @(posedge clk);
        taken = 1'b1;
        for (int k = 0; k < ORDER_SETS; k++)
          if (order_position(order_reads, w2[k], first_read) < 0) taken = 1'b0;
      end
      if (!taken) tb_error("mixed classes: W2 took no way within 2,000 cycles of the release");
      l2_cfg[7].hold_compacks = 1'b0;
    end
    wait_idle(20000);

    if (io) apb_write(REG_IO_MASK, 32'h0003);
    labels = '{"A", "W1", "W2", "Y", "V"};
    for (int k = 0; k < ORDER_SETS; k++) begin
      what = $sformatf("%s set %0d of slice %0d, Y sent %0d cycles after the release",
                       mixed ? "mixed classes," : (io ? "I/O write," : "one class,"),
                       int'(a[k][`HYL_SET_W-1:0]), k, shift + k);
      $display("%s: Y taken %0d cycles after A's entry retired", what,
               order_after_retire(a[k], y[k], first));
      lines    = '{a[k], w1[k], w2[k], y[k]};
      expected = lines;
      order_among(order_reads, first_read, lines, seen);
      order_expect({what, ": memory reads"}, expected, seen, lines, labels);
      if (!mixed) begin
        lines = '{a[k], w1[k], w2[k], y[k], v[k]};
        if (io) expected = '{a[k], w1[k], v[k], w2[k], y[k]};
        order_committed(lines, first, seen);
        order_expect({what, ": commits"}, expected, seen, lines, labels);
      end
    end
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
  endtask

  task automatic t_order_set_ways();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    order_set_round(0, 1'b0, 1'b0);
    order_set_round(0, 1'b1, 1'b0);
    order_set_round(ORDER_SETS, 1'b0, 1'b1);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // A WriteBack of line L meets the waiters of L's set. In the
  // non-inclusive build L has left the LLC, so its fill needs a way of
  // COS_MASK[0], which A holds: it parks between W1 and W2 and must take
  // the way after W1 and before W2 and the younger Y. In the inclusive
  // build L is in the LLC, so the WriteBack hits its own way and finishes
  // while A still holds way 0.
  task automatic order_writeback_round(int shift);
    longint a[ORDER_WB_SETS];
    longint l[ORDER_WB_SETS];
    longint m[ORDER_WB_SETS];
    longint w1[ORDER_WB_SETS];
    longint w2[ORDER_WB_SETS];
    longint y[ORDER_WB_SETS];
    longint grants[CORES];
    longint expected[$];
    longint seen[$];
    longint lines[$];
    string  labels[$];
    string  read_labels[$];
    string  what;
    int     set;
    int     first;
    int     first_read;

    order_mask(0, 16'h0001);
    order_mask(1, 16'h0002);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      set   = $urandom_range((1 << `HYL_SET_W) - 1);
      a[k]  = fresh_line(k, set);
      l[k]  = fresh_line(k, set);
      m[k]  = fresh_line(k, set);
      w1[k] = fresh_line(k, set);
      w2[k] = fresh_line(k, set);
      y[k]  = fresh_line(k, set);
    end

    // Core 6 holds L in M in way 1, then core 7 takes way 1 in the non-inclusive build
    l2_cfg[6].cos = 1;
    l2_cfg[7].cos = 1;
    for (int k = 0; k < ORDER_WB_SETS; k++) push(6, make_op(OP_STORE, l[k]));
    wait_idle(5000);
    if (!INCLUSIVE) begin
      for (int k = 0; k < ORDER_WB_SETS; k++) push(7, make_op(OP_LOAD, m[k], AFTER_DROP));
      wait_idle(5000);
    end
    l2_cfg[6].cos = 0;
    l2_cfg[7].cos = 0;
    first      = commit_log.size();
    first_read = order_reads.size();

    order_grants(grants);
    order_hold_acks(0, ORDER_WB_SETS, 1'b1);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(k, make_op(OP_LOAD, a[k], AFTER_DROP));
    order_wait_grants(0, ORDER_WB_SETS, grants, "A");

    order_parks_baseline();
    for (int k = 0; k < ORDER_WB_SETS; k++) push(4, make_op(OP_LOAD, w1[k], AFTER_DROP));
    order_expect_parks("W1", ORDER_WB_SETS);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(6, make_op(OP_EVICT, l[k]));
    if (INCLUSIVE) begin
      wait_core_idle(6, "WriteBack that hits while its set has waiters", 600);
    end else begin
      order_expect_parks("WriteBack", ORDER_WB_SETS);
    end
    for (int k = 0; k < ORDER_WB_SETS; k++) push(5, make_op(OP_LOAD, w2[k], AFTER_DROP));
    order_expect_parks("W2", ORDER_WB_SETS);

    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      push((k + 1) % ORDER_WB_SETS, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, shift + k));
      push((k + 1) % ORDER_WB_SETS, make_op(OP_LOAD, y[k], AFTER_DROP));
    end
    order_hold_acks(0, ORDER_WB_SETS, 1'b0);
    wait_idle(20000);

    labels      = '{"A", "WB", "W1", "W2", "Y"};
    read_labels = '{"A", "W1", "W2", "Y"};
    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      what = $sformatf("WriteBack in set %0d of slice %0d, Y sent %0d cycles after the release",
                       int'(a[k][`HYL_SET_W-1:0]), k, shift + k);
      lines = '{a[k], l[k], w1[k], w2[k], y[k]};
      if (INCLUSIVE) expected = '{a[k], l[k], w1[k], w2[k], y[k]};
      else expected = '{a[k], w1[k], l[k], w2[k], y[k]};
      order_committed(lines, first, seen);
      order_expect({what, ": commits"}, expected, seen, lines, labels);
      lines    = '{a[k], w1[k], w2[k], y[k]};
      expected = lines;
      order_among(order_reads, first_read, lines, seen);
      order_expect({what, ": memory reads"}, expected, seen, lines, read_labels);
    end
  endtask

  task automatic t_order_writeback_fill();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    order_writeback_round(0);
    order_writeback_round(ORDER_WB_SETS);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // Writeback buffer entries. Every core c holds a victim line of its own
  // set in M and sits on its snoops, and a miss in that set
  // back-invalidates it, so all eight entries are reserved. In the
  // inclusive build the victim is the only LLC way of class 2, in the other
  // build one of twelve filter entries of the set.
  task automatic order_block_entries(int slice, ref longint blocked[$]);
    longint held[$];
    longint line;
    longint start;
    bit     all;
    int     set;

    order_mask(2, INCLUSIVE ? 16'h8000 : 16'h3FFC);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 2;
    blocked.delete();
    for (int c = 0; c < CORES; c++) begin
      set = $urandom_range((1 << `HYL_SET_W) - 1);
      for (int k = 0; k < (INCLUSIVE ? 1 : `HYL_FILTER_WAYS); k++) begin
        line = fresh_line(slice, set);
        if (k == 0) held.push_back(line);
        push(c, make_op(OP_STORE, line));
      end
      blocked.push_back(fresh_line(slice, set));
    end
    wait_idle(20000);

    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_snoops = 1'b1;
    for (int c = 0; c < CORES; c++) push((c + 1) % CORES, make_op(OP_LOAD, blocked[c], AFTER_DROP));
    start = cycle;
    all = 1'b0;
    while (!all && cycle - start < 2000) begin
      @(posedge clk);
      all = 1'b1;
      foreach (held[c]) if (!order_snoop_at.exists(held[c])) all = 1'b0;
    end
    foreach (held[c])
      if (!order_snoop_at.exists(held[c]))
        tb_error($sformatf("core %0d was not snooped for its victim %0h within 2,000 cycles", c,
                           held[c]));
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
  endtask

  // A line left dirty in the LLC with no holder, in the only way of a class
  task automatic order_dirty(int core, int cos, longint line);
    l2_cfg[core].cos = cos;
    push(core, make_op(OP_STORE, line, AFTER_EVICT));
    wait_idle(5000);
    l2_cfg[core].cos = 0;
  endtask

  // Waiters for an entry, oldest first: P1, W1 (the oldest waiter of set S,
  // woken by a mask write into a dirty way), X's WriteBack (non-inclusive
  // build), the I/O write V, P2, then P3 and P4 sent as an entry comes free. Each takes an
  // entry for a dirty victim, so the memory writes of the victims give the
  // order in which the entries were taken. Y misses in S after W1 and must
  // not take W1's way.
  task automatic t_order_wb_entries();
    longint blocked[$];
    longint dirty[$];
    longint waiters[$];
    longint expected[$];
    longint seen[$];
    longint lines[$];
    longint grants[CORES];
    string  labels[$];
    longint d_p1;
    longint d_p2;
    longint d_p3;
    longint d_p4;
    longint d_s;
    longint d_x;
    longint d_v;
    longint v;
    longint p1;
    longint p2;
    longint p3;
    longint p4;
    longint a;
    longint w1;
    longint y;
    longint x;
    longint x_out;
    int     slice;
    int     set;
    int     first;
    int     first_read;
    int     first_write;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    slice = $urandom_range(7);
    $display("slice %0d", slice);

    // Dirty victims: class 3 in way 14, class 0 in way 0
    order_mask(3, 16'h4000);
    order_mask(0, 16'h0001);
    order_mask(1, 16'h0002);
    d_p1 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    d_p2 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    d_p3 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    d_p4 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    set  = $urandom_range((1 << `HYL_SET_W) - 1);
    d_s  = fresh_line(slice, set);
    a    = fresh_line(slice, set);
    w1   = fresh_line(slice, set);
    y    = fresh_line(slice, set);
    p1   = fresh_line(slice, int'(d_p1[`HYL_SET_W-1:0]));
    p2   = fresh_line(slice, int'(d_p2[`HYL_SET_W-1:0]));
    p3   = fresh_line(slice, int'(d_p3[`HYL_SET_W-1:0]));
    p4   = fresh_line(slice, int'(d_p4[`HYL_SET_W-1:0]));
    d_x  = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    x    = fresh_line(slice, int'(d_x[`HYL_SET_W-1:0]));
    x_out = fresh_line(slice, int'(d_x[`HYL_SET_W-1:0]));
    d_v  = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    v    = fresh_line(slice, int'(d_v[`HYL_SET_W-1:0]));
    order_dirty(0, 3, d_p1);
    order_dirty(0, 3, d_p2);
    order_dirty(0, 3, d_p3);
    order_dirty(0, 3, d_p4);
    order_dirty(1, 0, d_s);
    order_dirty(1, 0, d_x);
    order_dirty(1, 0, d_v);

    // X holds its line in M outside the LLC (non-inclusive build)
    if (!INCLUSIVE) begin
      l2_cfg[2].cos = 1;
      push(2, make_op(OP_STORE, x));
      wait_idle(5000);
      l2_cfg[7].cos = 1;
      push(7, make_op(OP_LOAD, x_out, AFTER_DROP));
      wait_idle(5000);
      l2_cfg[2].cos = 0;
      l2_cfg[7].cos = 0;
    end

    order_block_entries(slice, blocked);

    // A holds way 1 of S, the only way class 0 has for now
    order_mask(0, 16'h0002);
    order_grants(grants);
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, "A", 2000);
    first       = commit_log.size();
    first_read  = order_reads.size();
    first_write = order_writes.size();

    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_expect_parks("W1 on its set", 1);
    l2_cfg[5].cos = 3;
    push(5, make_op(OP_LOAD, p1, AFTER_DROP));
    order_expect_parks("P1 on an entry", 1);

    // The mask write wakes W1, which finds way 0 and its dirty line
    order_mask(0, 16'h0001);
    order_expect_parks("W1 on an entry", 1);
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    order_expect_parks("Y", 1);
    if (!INCLUSIVE) begin
      push(2, make_op(OP_EVICT, x));
      order_expect_parks("X's WriteBack on an entry", 1);
    end
    apb_write(REG_IO_MASK, 32'h0001);
    u_io.write(0, addr_of(v), 1, 5);
    order_expect_parks("I/O write V on an entry", 1);
    push(5, make_op(OP_LOAD, p2, AFTER_DROP));
    order_expect_parks("P2 on an entry", 1);

    dirty = '{d_p1, d_s, d_x, d_v, d_p2, d_p3, d_p4};
    order_among(order_writes, first_write, dirty, seen);
    if (seen.size() != 0)
      tb_error($sformatf("%0d dirty victims written while every writeback buffer entry was reserved",
                         seen.size()));

    // One entry comes free, and P3 and P4 arrive as it does
    l2_cfg[7].cos = 3;
    push(7, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 2));
    push(7, make_op(OP_LOAD, p3, AFTER_DROP));
    l2_cfg[0].cos = 3;
    push(0, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 5));
    push(0, make_op(OP_LOAD, p4, AFTER_DROP));
    l2_cfg[0].hold_snoops = 1'b0;
    wait_cycles(1500);
    for (int c = 1; c < CORES; c++) l2_cfg[c].hold_snoops = 1'b0;
    wait_cycles(200);
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    apb_write(REG_IO_MASK, 32'h0003);
    labels = '{"P1", "W1", "X", "V", "P2", "P3", "P4"};
    order_among(order_writes, first_write, dirty, seen);
    if (INCLUSIVE) expected = '{d_p1, d_s, d_v, d_p2};
    else expected = '{d_p1, d_s, d_x, d_v, d_p2};
    for (int k = 0; k < expected.size(); k++) begin
      if (k >= seen.size() || seen[k] != expected[k]) begin
        order_expect("writeback buffer entries", expected, seen, dirty, labels);
        break;
      end
    end
    if (seen.size() != expected.size() + 2)
      tb_error($sformatf("%0d dirty victims written, %0d expected", seen.size(),
                         expected.size() + 2));
    $display("writeback buffer entries: victims written %s",
             order_text(seen, dirty, labels));
    waiters = '{p1, w1, x, v, p2, p3, p4};
    foreach (dirty[k]) begin
      int at;
      at = order_position(order_writes, dirty[k], first_write);
      $display("%s: line %0h taken at cycle %0d, victim %0h written at cycle %0d", labels[k],
               waiters[k], order_taken_at(waiters[k], first), dirty[k],
               (at < 0) ? -1 : order_write_cycles[at]);
    end

    labels   = '{"W1", "Y"};
    lines    = '{w1, y};
    order_among(order_reads, first_read, lines, seen);
    order_expect("set S: memory reads", lines, seen, lines, labels);
    order_committed(lines, first, seen);
    order_expect("set S: commits", lines, seen, lines, labels);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // Snoop queue places. Core 0 takes one snoop at a time and sits on it,
  // so five ReadShareds of its lines keep all four places. Q1 to Q3 then
  // park in turn, and a younger N is sent a few cycles after core 0 lets go.
  task automatic t_order_snoop_queue();
    longint held[ORDER_SNOOP_ROUNDS][5];
    longint wanted[ORDER_SNOOP_ROUNDS][4];
    longint expected[$];
    longint seen[$];
    longint start;
    string  labels[$];
    int     holder[4];
    int     snooped;
    int     first;
    int     slice;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    l2_cfg[0].snp_depth = 1;
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    slice  = $urandom_range(7);
    holder = '{5, 6, 7, 5};
    $display("slice %0d", slice);

    for (int r = 0; r < ORDER_SNOOP_ROUNDS; r++) begin
      for (int j = 0; j < 5; j++) begin
        held[r][j] = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
        push(0, make_op(OP_LOAD, held[r][j]));
      end
      for (int j = 0; j < 4; j++) begin
        wanted[r][j] = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
        push(holder[j], make_op(OP_LOAD, wanted[r][j]));
      end
    end
    wait_idle(10000);

    labels = '{"Q1", "Q2", "Q3", "N"};
    for (int r = 0; r < ORDER_SNOOP_ROUNDS; r++) begin
      l2_cfg[0].hold_snoops = 1'b1;
      for (int j = 0; j < 5; j++) push(1 + j % 4, make_op(OP_LOAD, held[r][j], AFTER_DROP));
      start = cycle;
      snooped = 0;
      while (snooped == 0 && cycle - start < 1000) begin
        @(posedge clk);
        for (int j = 0; j < 5; j++) if (order_snoop_at.exists(held[r][j])) snooped++;
      end
      if (snooped == 0) tb_error($sformatf("round %0d: core 0 got no snoop within 1,000 cycles", r));
      wait_cycles(60);
      snooped = 0;
      for (int j = 0; j < 5; j++) if (order_snoop_at.exists(held[r][j])) snooped++;
      if (snooped != 1)
        tb_error($sformatf("round %0d: %0d snoops reached core 0, which takes one", r, snooped));

      order_parks_baseline();
      for (int j = 0; j < 3; j++) begin
        push(1 + j, make_op(OP_LOAD, wanted[r][j], AFTER_DROP));
        order_expect_parks($sformatf("round %0d Q%0d", r, j + 1), 1);
      end
      first = commit_log.size();
      push(6, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 2 * r));
      push(6, make_op(OP_LOAD, wanted[r][3], AFTER_DROP));
      l2_cfg[0].hold_snoops = 1'b0;
      wait_idle(10000);

      expected.delete();
      seen.delete();
      for (int j = 0; j < 4; j++) begin
        expected.push_back(wanted[r][j]);
        if (!order_snoop_at.exists(wanted[r][j]))
          tb_error($sformatf("round %0d: %s's line was never snooped", r, labels[j]));
      end
      $display("round %0d, N sent %0d cycles after the release and taken at cycle %0d: first snoops at %0d %0d %0d %0d",
               r, 2 * r, order_taken_at(wanted[r][3], first), order_snoop_at[wanted[r][0]],
               order_snoop_at[wanted[r][1]], order_snoop_at[wanted[r][2]],
               order_snoop_at[wanted[r][3]]);
      for (int j = 1; j < 4; j++)
        if (order_snoop_at[wanted[r][j]] < order_snoop_at[wanted[r][j-1]])
          tb_error($sformatf("round %0d: %s's snoop left at cycle %0d, before %s's at %0d", r,
                             labels[j], order_snoop_at[wanted[r][j]], labels[j-1],
                             order_snoop_at[wanted[r][j-1]]));
    end
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // Cycle of a line's first memory read or commit from a start index, or -1

  function automatic longint order_read_at(longint line, int first);
    int at;
    at = order_position(order_reads, line, first);
    return (at < 0) ? -1 : order_read_cycles[at];
  endfunction

  function automatic longint order_commit_at(longint line, int first);
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == line) return commit_log[i].cycle;
    return -1;
  endfunction

  task automatic order_wait_read(longint line, int first, longint limit);
    longint start;
    start = cycle;
    while (order_position(order_reads, line, first) < 0 && cycle - start < limit) @(posedge clk);
  endtask

  // Every change of the PARK count over a window, then the count expected by its end
  task automatic order_park_log(string what, int count, longint window);
    longint value;
    longint last;
    longint start;
    start = cycle;
    last  = order_parks;
    while (cycle - start < window) begin
      read_event(EVT_PARK, value);
      if (value != last) $display("%s: PARK count %0d at cycle %0d", what, value - order_parks, cycle);
      last = value;
    end
    order_park_step(what, count);
  endtask

  task automatic order_park_step(string what, int count);
    order_expect_parks(what, count);
    $display("%s: counted by cycle %0d", what, cycle);
  endtask

  // The oldest waiter of a set leaves for the writeback buffer queue. A
  // holds way 1 of set S, W1 (class 0) and W2 (class 1) park on it, and a
  // write of COS_MASK[1] gives W2 the empty way 2 but wakes only W1. With
  // every writeback buffer entry reserved, P1 parks on an entry, and a write
  // of COS_MASK[0] then wakes W1 into way 0, whose dirty line needs an
  // entry. W1 must queue behind P1 and ahead of P2, and the younger Y0 and
  // Y1 must not take the ways of W1 and W2 nor, in the inclusive build, an
  // entry for their back-invalidations ahead of W1. In the inclusive build
  // W2 needs only way 2, which W1 may not take, so it must take it at once.
  // In the other build W2 also needs a filter way of S, and W1 may take any
  // free one, so W2 parks again when W1 leaves and must take its ways after
  // W1 has its entry. With close set, Y0 and Y1 leave as the mask is
  // written, otherwise each is sent once the parks before it have been
  // counted. With hurry set, P2 is sent as soon as the parks that follow the
  // mask write have been counted, so its age against W1 is not known and W1
  // is checked against P1 and Y1 only.
  task automatic order_leave_round(bit close, bit hurry = 1'b0);
    longint blocked[$];
    longint dirty[$];
    longint lines[$];
    longint seen[$];
    longint grants[CORES];
    string  labels[$];
    string  what;
    longint d_p1;
    longint d_p2;
    longint d_s;
    longint p1;
    longint p2;
    longint a;
    longint w1;
    longint w2;
    longint y0;
    longint y1;
    longint woken_at;
    longint released_at;
    longint answered_at;
    longint s_write;
    int     slice;
    int     set;
    int     first;
    int     first_read;
    int     first_write;
    int     wake_read;

    slice = $urandom_range(7);
    what  = $sformatf("slice %0d, Y0 and Y1 sent %s%s", slice,
                      close ? "with the mask write" : "after W1 parked on an entry",
                      hurry ? ", P2 close behind" : "");
    $display("%s", what);

    // Dirty victims: class 3 in way 14, class 0 in way 0
    order_mask(3, 16'h4000);
    order_mask(0, 16'h0001);
    order_mask(1, 16'h0002);
    set  = $urandom_range((1 << `HYL_SET_W) - 1);
    d_s  = fresh_line(slice, set);
    a    = fresh_line(slice, set);
    w1   = fresh_line(slice, set);
    w2   = fresh_line(slice, set);
    y0   = fresh_line(slice, set);
    y1   = fresh_line(slice, set);
    d_p1 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    d_p2 = fresh_line(slice, $urandom_range((1 << `HYL_SET_W) - 1));
    p1   = fresh_line(slice, int'(d_p1[`HYL_SET_W-1:0]));
    p2   = fresh_line(slice, int'(d_p2[`HYL_SET_W-1:0]));
    order_dirty(0, 3, d_p1);
    order_dirty(0, 3, d_p2);
    order_dirty(1, 0, d_s);

    order_block_entries(slice, blocked);
    lines = '{d_s, d_p1, d_p2};
    foreach (blocked[c])
      foreach (lines[k])
        if (blocked[c][`HYL_SET_W-1:0] == lines[k][`HYL_SET_W-1:0])
          tb_error($sformatf("%s: core %0d's blocking line %0h shares the set of %0h", what, c,
                             blocked[c], lines[k]));

    // A holds way 1, the only way of classes 0 and 1 for now
    order_mask(0, 16'h0002);
    order_grants(grants);
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, "A", 2000);
    first       = commit_log.size();
    first_read  = order_reads.size();
    first_write = order_writes.size();

    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);
    l2_cfg[5].cos = 1;
    push(5, make_op(OP_LOAD, w2, AFTER_DROP));
    order_park_step("W2 on its set", 1);

    // Way 2 opens to class 1, and only W1 is woken
    order_mask(1, 16'h0004);
    order_park_step("W1 again on its set", 1);
    wait_cycles(100);
    if (order_position(order_reads, w2, first_read) >= 0)
      tb_error($sformatf("%s: W2 took a way at cycle %0d while the older W1 waited", what,
                         order_read_at(w2, first_read)));

    l2_cfg[2].cos = 3;
    push(2, make_op(OP_LOAD, p1, AFTER_DROP));
    order_park_step("P1 on an entry", 1);

    // W1 woken into way 0
    l2_cfg[6].cos = 0;
    l2_cfg[7].cos = 1;
    if (close) begin
      push(6, make_op(OP_LOAD, y0, AFTER_DROP));
      push(7, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 2));
      push(7, make_op(OP_LOAD, y1, AFTER_DROP));
    end
    wake_read = order_reads.size();
    woken_at  = cycle;
    order_mask(0, 16'h0001);
    if (close) begin
      // The count cannot tell W1's park from the others, so we wait out a
      // window before P2 is sent
      if (INCLUSIVE) begin
        if (hurry) order_park_step("W1 on an entry, Y0 and Y1 on the set", 3);
        else order_park_log("W1 on an entry, Y0 and Y1 on the set", 3, 40);
      end else begin
        if (hurry) order_park_step("W1 on an entry, W2 again, Y0 and Y1 on the set", 4);
        else order_park_log("W1 on an entry, W2 again, Y0 and Y1 on the set", 4, 40);
      end
    end else begin
      if (INCLUSIVE) order_park_step("W1 on an entry", 1);
      else order_park_step("W1 on an entry, W2 again on the set", 2);
      push(6, make_op(OP_LOAD, y0, AFTER_DROP));
      order_park_step("Y0 on the set", 1);
      push(7, make_op(OP_LOAD, y1, AFTER_DROP));
      order_park_step("Y1 on the set", 1);
    end
    push(2, make_op(OP_LOAD, p2, AFTER_DROP));
    order_park_step("P2 on an entry", 1);

    // W2 at once, or in the non-inclusive build not while W1 waits
    if (INCLUSIVE) begin
      order_wait_read(w2, wake_read, 500);
      if (order_position(order_reads, w2, wake_read) < 0)
        tb_error($sformatf("%s: W2 took no way within 500 cycles of the mask write at cycle %0d, %s",
                           what, woken_at, "though W1 had taken way 0 and left for an entry"));
    end else begin
      wait_cycles(100);
      if (order_position(order_reads, w2, first_read) >= 0)
        tb_error($sformatf("%s: W2 read memory at cycle %0d, %0d cycles after the mask write, %s",
                           what, order_read_at(w2, first_read),
                           order_read_at(w2, first_read) - woken_at,
                           "while the older W1, which may take any filter way, waited for an entry"));
    end
    dirty = '{d_p1, d_s, d_p2};
    order_among(order_writes, first_write, dirty, seen);
    if (seen.size() != 0)
      tb_error($sformatf("%s: %0d dirty victims written while every entry was reserved", what,
                         seen.size()));

    // One entry comes free, then the rest and A's way
    released_at = cycle;
    l2_cfg[0].hold_snoops = 1'b0;
    wait_cycles(1500);
    for (int c = 1; c < CORES; c++) l2_cfg[c].hold_snoops = 1'b0;
    answered_at = cycle;
    $display("%s: core 0 answers from cycle %0d, the other cores from cycle %0d", what,
             released_at, answered_at);
    wait_cycles(200);
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    labels = '{"P1", "W1", "P2"};
    order_among(order_writes, first_write, dirty, seen);
    if (hurry) begin
      if (seen.size() == 0 || seen[0] != d_p1)
        tb_error($sformatf("%s: writeback buffer entries: P1 not first, seen %s", what,
                           order_text(seen, dirty, labels)));
    end else begin
      order_expect({what, ": writeback buffer entries"}, dirty, seen, dirty, labels);
    end

    // Y1's back-invalidation of W2's line needs an entry only in the inclusive build
    s_write = order_position(order_writes, d_s, first_write);
    s_write = (s_write < 0) ? -1 : order_write_cycles[s_write];
    if (order_snoop_at.exists(w2)) begin
      $display("%s: Y1's SnpInv of W2's line left at cycle %0d", what, order_snoop_at[w2]);
      if (order_snoop_at[w2] < answered_at && (s_write < 0 || s_write > answered_at))
        tb_error($sformatf("%s: Y1 took a writeback buffer entry (SnpInv of W2's line at cycle %0d) %s %0d, %s %0d",
                           what, order_snoop_at[w2], "while W1, parked for one since the mask write at",
                           woken_at, "got none until the other cores answered, its victim written at",
                           s_write));
    end
    foreach (dirty[k]) begin
      int at;
      at = order_position(order_writes, dirty[k], first_write);
      $display("%s: victim %0h written at cycle %0d", labels[k], dirty[k],
               (at < 0) ? -1 : order_write_cycles[at]);
    end

    $display("%s: mask write at %0d, memory reads W1 %0d W2 %0d Y0 %0d Y1 %0d", what, woken_at,
             order_read_at(w1, first_read), order_read_at(w2, first_read),
             order_read_at(y0, first_read), order_read_at(y1, first_read));
    $display("%s: arrivals W1 %0d W2 %0d Y0 %0d Y1 %0d P1 %0d P2 %0d", what,
             order_taken_at(w1, first), order_taken_at(w2, first), order_taken_at(y0, first),
             order_taken_at(y1, first), order_taken_at(p1, first), order_taken_at(p2, first));
    $display("%s: commits W1 %0d W2 %0d Y0 %0d Y1 %0d", what, order_commit_at(w1, first),
             order_commit_at(w2, first), order_commit_at(y0, first), order_commit_at(y1, first));
    if (!INCLUSIVE) begin
      labels = '{"W1", "W2"};
      lines  = '{w1, w2};
      order_among(order_reads, first_read, lines, seen);
      order_expect({what, ": filter ways, memory reads"}, lines, seen, lines, labels);
    end
    labels = '{"W1", "Y0"};
    lines  = '{w1, y0};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": way 0, memory reads"}, lines, seen, lines, labels);
    order_committed(lines, first, seen);
    order_expect({what, ": way 0, commits"}, lines, seen, lines, labels);
    labels = '{"W2", "Y1"};
    lines  = '{w2, y1};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": way 2, memory reads"}, lines, seen, lines, labels);
    order_committed(lines, first, seen);
    order_expect({what, ": way 2, commits"}, lines, seen, lines, labels);
    order_mask(1, 16'h0002);
  endtask

  task automatic t_order_set_wb_leave();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    order_leave_round(1'b0);
    order_leave_round(1'b1);
    order_leave_round(1'b1, 1'b1);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // Core 6 holds L in M in way 3 of every set, then core 7 takes way 3, so
  // only the snoop filter keeps L
  task automatic order_outside_llc(longint l[ORDER_WB_SETS], longint m[ORDER_WB_SETS]);
    order_mask(3, 16'h0008);
    l2_cfg[6].cos = 3;
    l2_cfg[7].cos = 3;
    for (int k = 0; k < ORDER_WB_SETS; k++) push(6, make_op(OP_STORE, l[k]));
    wait_idle(5000);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(7, make_op(OP_LOAD, m[k], AFTER_DROP));
    wait_idle(5000);
    l2_cfg[6].cos = 0;
    l2_cfg[7].cos = 0;
  endtask

  // The WriteBack of L meets a waiter that has not been woken. A holds way
  // 1, W1 (class 1) and W2 (class 2) park on it, and a write of COS_MASK[2]
  // gives W2 way 2, the only way of COS_MASK[0], but wakes only W1. L's
  // WriteBack, which needs way 2 too, arrives next and must park and fill
  // after W2.
  task automatic order_noninc_mask_round();
    longint a[ORDER_WB_SETS];
    longint l[ORDER_WB_SETS];
    longint m[ORDER_WB_SETS];
    longint w1[ORDER_WB_SETS];
    longint w2[ORDER_WB_SETS];
    longint grants[CORES];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    string  what;
    longint sent_at;
    int     set;
    int     at;
    int     first;
    int     first_read;
    int     first_write;

    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      set   = $urandom_range((1 << `HYL_SET_W) - 1);
      a[k]  = fresh_line(k, set);
      l[k]  = fresh_line(k, set);
      m[k]  = fresh_line(k, set);
      w1[k] = fresh_line(k, set);
      w2[k] = fresh_line(k, set);
    end
    order_outside_llc(l, m);

    order_mask(0, 16'h0004);
    order_mask(1, 16'h0002);
    order_mask(2, 16'h0002);
    for (int c = 0; c < 5; c++) l2_cfg[c].cos = 1;
    l2_cfg[5].cos = 2;
    first       = commit_log.size();
    first_read  = order_reads.size();
    first_write = order_writes.size();

    order_grants(grants);
    order_hold_acks(0, ORDER_WB_SETS, 1'b1);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(k, make_op(OP_LOAD, a[k], AFTER_DROP));
    order_wait_grants(0, ORDER_WB_SETS, grants, "A");

    order_parks_baseline();
    for (int k = 0; k < ORDER_WB_SETS; k++) push(4, make_op(OP_LOAD, w1[k], AFTER_DROP));
    order_park_step("W1", ORDER_WB_SETS);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(5, make_op(OP_LOAD, w2[k], AFTER_DROP));
    order_park_step("W2", ORDER_WB_SETS);

    // Way 2 opens to class 2, and only W1 is woken
    order_mask(2, 16'h0004);
    order_park_step("W1 again", ORDER_WB_SETS);
    wait_cycles(100);
    for (int k = 0; k < ORDER_WB_SETS; k++)
      if (order_position(order_reads, w2[k], first_read) >= 0)
        tb_error($sformatf("slice %0d: W2 took a way at cycle %0d while the older W1 waited", k,
                           order_read_at(w2[k], first_read)));

    sent_at = cycle;
    for (int k = 0; k < ORDER_WB_SETS; k++) push(6, make_op(OP_EVICT, l[k]));
    order_park_step("WriteBack", ORDER_WB_SETS);
    wait_cycles(200);
    for (int k = 0; k < ORDER_WB_SETS; k++)
      if (order_commit_at(l[k], first) >= 0)
        tb_error($sformatf("slice %0d: L's WriteBack committed at cycle %0d, %s", k,
                           order_commit_at(l[k], first),
                           "though the older W2 may take way 2 and still waits"));

    order_hold_acks(0, ORDER_WB_SETS, 1'b0);
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      what = $sformatf("mask round, set %0d of slice %0d", int'(a[k][`HYL_SET_W-1:0]), k);
      // A memory write of L means W2's fill replaced L's dirty copy in way 2
      at = order_position(order_writes, l[k], first_write);
      $display("%s: WriteBack sent at %0d, taken at %0d and committed at %0d, W2 read at %0d and committed at %0d, L written to memory at %0d",
               what, sent_at, order_taken_at(l[k], first), order_commit_at(l[k], first),
               order_read_at(w2[k], first_read), order_commit_at(w2[k], first),
               (at < 0) ? -1 : order_write_cycles[at]);
      labels = '{"A", "W1", "W2"};
      lines  = '{a[k], w1[k], w2[k]};
      order_among(order_reads, first_read, lines, seen);
      order_expect({what, ": memory reads"}, lines, seen, lines, labels);
      labels = '{"A", "W2", "WB"};
      lines  = '{a[k], w2[k], l[k]};
      order_committed(lines, first, seen);
      order_expect({what, ": commits"}, lines, seen, lines, labels);
    end
    order_mask(1, 16'hFFFF);
    order_mask(2, 16'hFFFF);
  endtask

  // The WriteBack of L arrives after W1 and W2 have parked behind A on way
  // 0, the only way of COS_MASK[0], a different number of cycles after A's
  // CompAck is released in every set. Some arrive before W1's pass.
  task automatic order_noninc_release_round(int shift);
    longint a[ORDER_WB_SETS];
    longint l[ORDER_WB_SETS];
    longint m[ORDER_WB_SETS];
    longint w1[ORDER_WB_SETS];
    longint w2[ORDER_WB_SETS];
    longint grants[CORES];
    longint lines[$];
    longint seen[$];
    string  labels[$];
    string  what;
    int     set;
    int     first;
    int     first_read;

    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      set   = $urandom_range((1 << `HYL_SET_W) - 1);
      a[k]  = fresh_line(k, set);
      l[k]  = fresh_line(k, set);
      m[k]  = fresh_line(k, set);
      w1[k] = fresh_line(k, set);
      w2[k] = fresh_line(k, set);
    end
    order_outside_llc(l, m);

    order_mask(0, 16'h0001);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    first      = commit_log.size();
    first_read = order_reads.size();

    order_grants(grants);
    order_hold_acks(0, ORDER_WB_SETS, 1'b1);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(k, make_op(OP_LOAD, a[k], AFTER_DROP));
    order_wait_grants(0, ORDER_WB_SETS, grants, "A");

    order_parks_baseline();
    for (int k = 0; k < ORDER_WB_SETS; k++) push(4, make_op(OP_LOAD, w1[k], AFTER_DROP));
    order_park_step("W1", ORDER_WB_SETS);
    for (int k = 0; k < ORDER_WB_SETS; k++) push(5, make_op(OP_LOAD, w2[k], AFTER_DROP));
    order_park_step("W2", ORDER_WB_SETS);

    push(6, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, shift));
    for (int k = 0; k < ORDER_WB_SETS; k++) push(6, make_op(OP_EVICT, l[k]));
    order_hold_acks(0, ORDER_WB_SETS, 1'b0);
    wait_idle(20000);

    for (int k = 0; k < ORDER_WB_SETS; k++) begin
      what = $sformatf("release round, set %0d of slice %0d, WriteBacks sent %0d cycles after the release",
                       int'(a[k][`HYL_SET_W-1:0]), k, shift);
      $display("%s: WriteBack taken %0d cycles after A's entry retired, committed at %0d; W1 read at %0d, W2 at %0d",
               what, order_after_retire(a[k], l[k], first), order_commit_at(l[k], first),
               order_read_at(w1[k], first_read), order_read_at(w2[k], first_read));
      labels = '{"A", "W1", "W2"};
      lines  = '{a[k], w1[k], w2[k]};
      order_among(order_reads, first_read, lines, seen);
      order_expect({what, ": memory reads"}, lines, seen, lines, labels);
      labels = '{"A", "W1", "W2", "WB"};
      lines  = '{a[k], w1[k], w2[k], l[k]};
      order_committed(lines, first, seen);
      order_expect({what, ": commits"}, lines, seen, lines, labels);
    end
  endtask

  task automatic t_order_noninc_wb_fill();
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error("an inclusive WriteBack always hits its own way, so this test needs the non-inclusive build");
      return;
    end
    queue_watch_begin();
    order_noninc_mask_round();
    order_noninc_release_round(0);
    order_noninc_release_round(3);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  // Memory reads, and with commits set also commits, in the order W1, Y
  task automatic order_expect_w1_y(string what, longint w1, longint y, int first, int first_read,
                                   bit commits);
    longint lines[$];
    longint seen[$];
    string  labels[$];

    $display("%s: arrivals W1 %0d Y %0d, memory reads W1 %0d Y %0d, commits W1 %0d Y %0d", what,
             order_taken_at(w1, first), order_taken_at(y, first), order_read_at(w1, first_read),
             order_read_at(y, first_read), order_commit_at(w1, first), order_commit_at(y, first));
    labels = '{"W1", "Y"};
    lines  = '{w1, y};
    order_among(order_reads, first_read, lines, seen);
    order_expect({what, ": memory reads"}, lines, seen, lines, labels);
    if (commits) begin
      order_committed(lines, first, seen);
      order_expect({what, ": commits"}, lines, seen, lines, labels);
    end
  endtask

  // Core 7 holds the victims of set S and A holds way 1 behind its CompAck,
  // the only way of class 0 and, with class_one set, of class 1. W1 parks on
  // S, and core 0 sits on one snoop while four more jobs fill the snoop queue.
  task automatic order_snoop_fill(int slice, int set, string what, bit class_one,
                                  output longint a, output longint w1, output longint y,
                                  output int first, output int first_read);
    longint held[5];
    longint grants[CORES];
    longint start;
    int     senders[5];
    int     other;
    int     snooped;

    senders = '{1, 2, 5, 6, 1};

    // Victims of S held by core 7, snooped lines held by core 0
    order_mask(0, 16'h0001);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    for (int k = 0; k < (INCLUSIVE ? 1 : `HYL_FILTER_WAYS); k++)
      push(7, make_op(OP_LOAD, fresh_line(slice, set)));
    for (int j = 0; j < 5; j++) begin
      other   = (set + 1 + $urandom_range((1 << `HYL_SET_W) - 2)) % (1 << `HYL_SET_W);
      held[j] = fresh_line(slice, other);
      push(0, make_op(OP_LOAD, held[j]));
    end
    a  = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    y  = fresh_line(slice, set);
    wait_idle(10000);

    // A holds way 1, the only way of class 0, and of class 1 with class_one
    order_mask(0, 16'h0002);
    if (class_one) order_mask(1, 16'h0002);
    order_grants(grants);
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, "A", 2000);
    first      = commit_log.size();
    first_read = order_reads.size();

    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);

    // Snoop queue full
    l2_cfg[0].hold_snoops = 1'b1;
    for (int j = 0; j < 5; j++) push(senders[j], make_op(OP_LOAD, held[j], AFTER_DROP));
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
    order_parks_baseline();
  endtask

  // A waiter of a set that leaves for a snoop queue place. Core 7 holds the
  // victims of set S (the LLC line in way 0, or every filter entry of the
  // set), A holds way 1 behind its CompAck and W1 parks on S. Core 0 takes
  // one snoop and sits on it, so four more jobs fill the snoop queue. W1 is
  // then woken by a mask write into way 0 or by A's retirement into way 1,
  // and its victim's SnpInv finds no place. Y parks on S behind it. While
  // W1 waits for its place, A retires if it has not yet, and the mask is
  // written again, with open_way adding the empty way 2 for both of them.
  task automatic order_snoop_set_round(bit retire_wake, bit open_way);
    string  what;
    longint a;
    longint w1;
    longint y;
    longint woken_at;
    longint opened_at;
    longint released_at;
    bit [15:0] way_mask;
    int     slice;
    int     set;
    int     first;
    int     first_read;

    slice    = $urandom_range(7);
    set      = $urandom_range((1 << `HYL_SET_W) - 1);
    way_mask = retire_wake ? 16'h0002 : 16'h0001;
    what     = $sformatf("slice %0d set %0d, W1 woken by %s%s", slice, set,
                         retire_wake ? "A's retirement" : "a mask write",
                         open_way ? ", way 2 opened while it waits" : "");
    $display("%s", what);

    order_snoop_fill(slice, set, what, 1'b0, a, w1, y, first, first_read);

    // W1 woken into a way whose victim needs a snoop
    woken_at = cycle;
    if (retire_wake) l2_cfg[3].hold_compacks = 1'b0;
    else order_mask(0, way_mask);
    order_park_step("W1 on a snoop queue place", 1);
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    order_park_step("Y on its set", 1);
    if (order_position(order_reads, w1, first_read) >= 0)
      $display("%s: W1 read memory at cycle %0d, before its snoop had a place", what,
               order_read_at(w1, first_read));

    // A retirement in S and a mask write each wake the oldest waiter of S,
    // which is W1 and not Y
    if (!retire_wake) l2_cfg[3].hold_compacks = 1'b0;
    wait_cycles(100);
    opened_at = cycle;
    order_mask(0, open_way ? (way_mask | 16'h0004) : way_mask);
    wait_cycles(300);
    if (order_position(order_reads, y, first_read) >= 0 &&
        order_position(order_reads, w1, first_read) < 0)
      tb_error($sformatf("%s: Y took a way (memory read at cycle %0d) after the mask write at %0d, %s",
                         what, order_read_at(y, first_read), opened_at,
                         "while the older W1 of its set still waited for a snoop queue place"));

    released_at = cycle;
    l2_cfg[0].hold_snoops = 1'b0;
    wait_idle(20000);

    $display("%s: woken at %0d, mask written again at %0d, core 0 answers from %0d", what,
             woken_at, opened_at, released_at);
    order_expect_w1_y(what, w1, y, first, first_read, !open_way);
    order_mask(0, 16'hFFFF);
  endtask

  // The same waiter W1 of set S, woken by a mask write into way 0 while the
  // snoop queue is full, but the younger Y is of class 1, whose only way is
  // A's way 1. Y finds no way and parks on S while W1 waits for its place.
  // W1 first parked on S before Y, so once its snoop has a place it must
  // take way 0 and read memory while A still holds way 1, instead of
  // waiting on S behind Y.
  task automatic order_snoop_class_round();
    string  what;
    longint a;
    longint w1;
    longint y;
    longint released_at;
    longint freed_at;
    int     slice;
    int     set;
    int     first;
    int     first_read;

    slice   = $urandom_range(7);
    set     = $urandom_range((1 << `HYL_SET_W) - 1);
    what    = $sformatf("slice %0d set %0d, W1 woken by a mask write, Y of class 1 on way 1",
                        slice, set);
    $display("%s", what);

    order_snoop_fill(slice, set, what, 1'b1, a, w1, y, first, first_read);

    // W1 woken into way 0, whose victim needs a snoop, and Y finds no way
    order_mask(0, 16'h0001);
    order_park_step("W1 on a snoop queue place", 1);
    l2_cfg[6].cos = 1;
    push(6, make_op(OP_LOAD, y, AFTER_DROP));
    order_park_step("Y on its set", 1);
    wait_cycles(100);
    if (order_position(order_reads, w1, first_read) >= 0)
      $display("%s: W1 read memory at cycle %0d, before its snoop had a place", what,
               order_read_at(w1, first_read));

    // Snoop places come free while A still holds way 1
    released_at = cycle;
    l2_cfg[0].hold_snoops = 1'b0;
    order_wait_read(w1, first_read, 400);
    if (order_position(order_reads, w1, first_read) < 0)
      tb_error($sformatf("%s: W1 had no memory read within 400 cycles of cycle %0d, %s", what,
                         released_at, "when snoop places came free and only Y waited on S"));
    if (order_position(order_reads, y, first_read) >= 0)
      tb_error($sformatf("%s: Y read memory at cycle %0d, while A still held way 1", what,
                         order_read_at(y, first_read)));

    freed_at = cycle;
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);
    l2_cfg[6].cos = 0;

    $display("%s: core 0 answers from %0d, A released at %0d", what, released_at, freed_at);
    order_expect_w1_y(what, w1, y, first, first_read, 1'b1);
    order_mask(0, 16'hFFFF);
    order_mask(1, 16'hFFFF);
  endtask

  task automatic order_snoop_test(bit class_y);
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    l2_cfg[0].snp_depth = 1;
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    if (class_y) begin
      order_snoop_class_round();
    end else begin
      order_snoop_set_round(1'b0, 1'b0);
      order_snoop_set_round(1'b0, 1'b1);
      order_snoop_set_round(1'b1, 1'b0);
      order_snoop_set_round(1'b1, 1'b1);
    end
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  task automatic t_order_snpq_set_leave();
    order_snoop_test(1'b0);
  endtask

  task automatic t_order_snpq_set_class();
    order_snoop_test(1'b1);
  endtask

  // A waiter of a set that comes back from the writeback buffer queue to
  // find its way gone. Way 0 of S holds the dirty line D and every entry is
  // reserved, so W1, woken from S by a mask write into way 0, parks for an
  // entry. Before an entry comes free, way 0 is taken from W1 either by a
  // mask write that leaves class 0 only way 1, which A holds, or by H's hit
  // on D, which locks way 0. Y parks on S behind W1, and W1 must then take
  // the way that comes free next ahead of Y. Y is sent before way 0 is
  // taken, except in two cases where it is sent once way 0 is taken and is
  // still parked on S when W1 comes back with its entry. With class_y set,
  // Y is of class 1, whose only way is A's way 1. In the hit round of the
  // non-inclusive build, D has no filter entry, so H needs a filter way and
  // is not granted while Y waits on S.
  task automatic order_rejoin_round(bit hit, bit class_y = 1'b0);
    longint blocked[$];
    longint grants[CORES];
    string  what;
    longint d;
    longint a;
    longint w1;
    longint y;
    longint start;
    longint woken_at;
    longint released_at;
    longint freed_at;
    int     holder;
    int     at;
    int     slice;
    int     set;
    int     first;
    int     first_read;
    int     first_write;
    bit     late_y;

    slice  = $urandom_range(7);
    set    = $urandom_range((1 << `HYL_SET_W) - 1);
    holder = hit ? 2 : 3;
    late_y = class_y || (hit && !INCLUSIVE);
    what   = $sformatf("slice %0d set %0d, way 0 taken from W1 by %s%s", slice, set,
                       hit ? "a hit" : "a mask write", class_y ? ", Y of class 1 on way 1" : "");
    $display("%s", what);

    order_mask(0, 16'h0001);
    d  = fresh_line(slice, set);
    a  = fresh_line(slice, set);
    w1 = fresh_line(slice, set);
    y  = fresh_line(slice, set);
    order_dirty(1, 0, d);

    order_block_entries(slice, blocked);
    foreach (blocked[c])
      if (int'(blocked[c][`HYL_SET_W-1:0]) == set)
        tb_error($sformatf("%s: core %0d's blocking line %0h is in set %0d", what, c, blocked[c],
                           set));

    // A holds way 1, the only way of class 0 for now
    order_mask(0, 16'h0002);
    if (class_y) order_mask(1, 16'h0002);
    order_grants(grants);
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, a, AFTER_DROP));
    wait_grants(3, grants[3] + 1, "A", 2000);
    first       = commit_log.size();
    first_read  = order_reads.size();
    first_write = order_writes.size();

    order_parks_baseline();
    push(4, make_op(OP_LOAD, w1, AFTER_DROP));
    order_park_step("W1 on its set", 1);

    // W1 woken into way 0, whose dirty line needs an entry
    woken_at = cycle;
    order_mask(0, 16'h0001);
    order_park_step("W1 on an entry", 1);
    if (!late_y) begin
      push(6, make_op(OP_LOAD, y, AFTER_DROP));
      order_park_step("Y on its set", 1);
    end

    // Way 0 taken from W1
    if (hit) begin
      l2_cfg[2].hold_compacks = 1'b1;
      order_grants(grants);
      push(2, make_op(OP_LOAD, d, AFTER_DROP));
      start = cycle;
      while (l2_stat[2].grants <= grants[2] && cycle - start < 1000) @(posedge clk);
      $display("%s: H's read of D sent at %0d, granted %s", what, start,
               (l2_stat[2].grants > grants[2]) ? $sformatf("at %0d", cycle) : "not yet");
    end else begin
      order_mask(0, 16'h0002);
      wait_cycles(100);
    end
    if (late_y) begin
      order_parks_baseline();
      if (class_y) l2_cfg[6].cos = 1;
      push(6, make_op(OP_LOAD, y, AFTER_DROP));
      order_park_step("Y on its set", 1);
    end

    // Entries come free while the way W1 may take is still held
    released_at = cycle;
    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_snoops = 1'b0;
    wait_cycles(400);
    if (order_position(order_reads, y, first_read) >= 0)
      tb_error($sformatf("%s: Y read memory at cycle %0d, while W1 waited and %s still held the way",
                         what, order_read_at(y, first_read), hit ? "H" : "A"));
    if (order_position(order_reads, w1, first_read) >= 0)
      $display("%s: W1 read memory at cycle %0d, while %s still held the way", what,
               order_read_at(w1, first_read), hit ? "H" : "A");

    freed_at = cycle;
    l2_cfg[holder].hold_compacks = 1'b0;
    wait_cycles(200);
    if (class_y && hit && order_position(order_reads, w1, first_read) < 0)
      tb_error($sformatf("%s: W1 had no memory read within 200 cycles of H's release at %0d, %s",
                         what, freed_at, "while only the younger Y waited on S"));
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle(20000);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;

    at = order_position(order_writes, d, first_write);
    $display("%s: W1 woken at %0d, entries free from %0d, way freed at %0d, D written at %0d", what,
             woken_at, released_at, freed_at, (at < 0) ? -1 : order_write_cycles[at]);
    order_expect_w1_y(what, w1, y, first, first_read, 1'b1);
    order_mask(0, 16'hFFFF);
    if (class_y) order_mask(1, 16'hFFFF);
  endtask

  task automatic order_rejoin_test(bit class_y);
    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    queue_watch_begin();
    order_rejoin_round(1'b0, class_y);
    order_rejoin_round(1'b1, class_y);
    queue_watch_on = 1'b0;
    print_stats();
  endtask

  task automatic t_order_set_rejoin();
    order_rejoin_test(1'b0);
  endtask

  task automatic t_order_set_rejoin_young();
    order_rejoin_test(1'b1);
  endtask
