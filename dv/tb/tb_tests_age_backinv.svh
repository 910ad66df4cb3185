// A WriteBack that waits for a writeback buffer entry while a younger miss
// back-invalidates its line as a filter victim

  task automatic t_order_wb_backinv();
    longint dirty[$];
    longint fills[$];
    longint filler[$];
    bit     used[int];
    longint d, l, m, y, z;
    longint parks;
    longint granted;
    int     slice, set, other;
    string  what;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error("the filter victim needs the non-inclusive build");
      return;
    end
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    what  = $sformatf("slice %0d set %0d", slice, set);
    $display("%s", what);
    d = fresh_line(slice, set);
    l = fresh_line(slice, set);
    m = fresh_line(slice, set);
    y = fresh_line(slice, set);
    z = fresh_line(slice, set);

    // D dirty in way 0, twelve dirty lines in way 2 of other sets
    order_mask(0, 16'h0001);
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

    // L held M by core 5 in filter way 0, M and ten more lines fill the
    // filter row, so L is the first filter way not recently used
    order_mask(3, 16'h0008);
    l2_cfg[5].cos = 3;
    push(5, make_op(OP_STORE, l));
    wait_idle(5000);
    l2_cfg[6].cos = 3;
    push(6, make_op(OP_LOAD, m, AFTER_DROP));
    wait_idle(5000);
    order_mask(3, 16'hFFF0);
    for (int k = 0; k < `HYL_FILTER_WAYS - 2; k++) begin
      filler.push_back(fresh_line(slice, set));
      push(6, make_op(OP_LOAD, filler[k], AFTER_DROP));
      wait_idle(5000);
    end
    l2_cfg[5].cos = 0;
    l2_cfg[6].cos = 0;
    order_mask(1, 16'h0001);

    // Every writeback buffer entry held behind a low AWREADY
    fixes_hold_awready(1'b1);
    l2_cfg[7].cos = 2;
    foreach (fills[k]) push(7, make_op(OP_LOAD, fills[k], AFTER_DROP));
    wait_cycles(600);

    // L's WriteBack waits for an entry, Y (filter victim L) and Z (way 0) park on S
    l2_cfg[5].hold_snoops = 1'b1;
    push(5, make_op(OP_EVICT, l));
    wait_cycles(100);
    l2_cfg[3].cos = 2;
    push(3, make_op(OP_LOAD, y, AFTER_DROP));
    wait_cycles(100);
    l2_cfg[2].cos = 1;
    granted = l2_stat[2].grants;
    push(2, make_op(OP_LOAD, z, AFTER_DROP));
    wait_cycles(100);
    read_event(EVT_PARK, parks);
    $display("cycle %0d: %0d parks so far", cycle, parks);

    // Entries come free while core 5 sits on Y's SnpInv of L
    $display("cycle %0d: AWREADY high", cycle);
    fixes_hold_awready(1'b0);
    wait_cycles(600);
    $display("cycle %0d: core 5 answers its snoops", cycle);
    l2_cfg[5].hold_snoops = 1'b0;
    wait_idle(20000);
    $display("cycle %0d: drained, Z grants %0d", cycle, l2_stat[2].grants - granted);
    if (l2_stat[2].grants - granted != 1) tb_error($sformatf("%s: Z was granted %0d times", what, l2_stat[2].grants - granted));
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    print_stats();
    final_sweep();
  endtask
