// A WriteBack slot that meets another front entry of its set

  // A request R of class 2 is the front entry of S and has just taken a
  // writeback buffer entry for its dirty victim in way 2 when L's WriteBack
  // would claim the victim writer for D in way 0. The slot must wait on the
  // set rather than become a second front entry, and Z of class 1 (way 0)
  // must not read memory ahead of L's WbAck
  task automatic t_order_wb_second_front();
    longint dirty[$];
    longint fills[$];
    bit     used[int];
    longint d, l, m, z, r, s2;
    int     slice, set, other;
    int     first, first_read, first_write;
    longint wback, z_read, r_read, granted;
    string  what;

    set_memory(ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, ORDER_MEMORY_LATENCY, 100, 0, 0);
    for (int c = 0; c < CORES; c++) l2_cfg[c].ddat_depth = 16;
    start_test();
    if (INCLUSIVE) begin
      tb_error("the victim writer needs the non-inclusive build");
      return;
    end
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    what  = $sformatf("slice %0d set %0d", slice, set);
    $display("%s", what);
    d = fresh_line(slice, set);
    l = fresh_line(slice, set);
    m = fresh_line(slice, set);
    z = fresh_line(slice, set);
    r = fresh_line(slice, set);
    s2 = fresh_line(slice, set);
    used[set] = 1'b1;

    order_mask(0, 16'h0001);
    order_dirty(1, 0, d);
    order_mask(2, 16'h0004);
    order_dirty(1, 2, s2);
    for (int j = 0; j < FIXES_DIRTY_SETS; j++) begin
      do other = $urandom_range((1 << `HYL_SET_W) - 1); while (used.exists(other));
      used[other] = 1'b1;
      dirty.push_back(fresh_line(slice, other));
      fills.push_back(fresh_line(slice, other));
    end
    l2_cfg[1].cos = 2;
    foreach (dirty[j]) push(1, make_op(OP_STORE, dirty[j], AFTER_EVICT));
    wait_idle(5000);
    l2_cfg[1].cos = 0;

    order_mask(3, 16'h0008);
    l2_cfg[5].cos = 3;
    push(5, make_op(OP_STORE, l));
    wait_idle(5000);
    l2_cfg[6].cos = 3;
    push(6, make_op(OP_LOAD, m, AFTER_DROP));
    wait_idle(5000);
    l2_cfg[5].cos = 0;
    l2_cfg[6].cos = 0;
    order_mask(1, 16'h0001);

    first       = commit_log.size();
    first_read  = order_reads.size();
    first_write = order_writes.size();
    fixes_hold_awready(1'b1);
    l2_cfg[7].cos = 2;
    foreach (fills[j]) push(7, make_op(OP_LOAD, fills[j], AFTER_DROP));
    wait_cycles(600);

    victim_wback_at.delete(slice);
    l2_cfg[3].cos = 2;
    push(3, make_op(OP_LOAD, r, AFTER_DROP));
    wait_cycles(100);
    l2_cfg[2].cos = 1;
    granted = l2_stat[2].grants;
    push(5, make_op(OP_EVICT, l));
    wait_cycles(2);
    $display("cycle %0d: AWREADY high", cycle);
    fixes_hold_awready(1'b0);
    wait_cycles(30);
    push(2, make_op(OP_LOAD, z, AFTER_DROP));
    wait_idle(20000);
    wback  = victim_wback_at.exists(slice) ? victim_wback_at[slice] : -1;
    z_read = order_read_at(z, first_read);
    r_read = order_read_at(r, first_read);
    $display("%s: L WbAck %0d, commits WriteBack %0d Z %0d R %0d, Z read %0d, R read %0d, D written %0d, S2 written %0d",
             what, wback, order_commit_at(l, first), order_commit_at(z, first), order_commit_at(r, first),
             z_read, r_read, victim_write_at(d, first_write), victim_write_at(s2, first_write));
    if (l2_stat[2].grants - granted != 1)
      tb_error($sformatf("%s: Z was granted %0d times", what, l2_stat[2].grants - granted));
    if (z_read >= 0 && wback >= 0 && z_read < wback)
      tb_error($sformatf("%s: Z read memory at %0d ahead of L's WbAck at %0d", what, z_read, wback));
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    for (int c = 0; c < 4; c++) order_mask(c, 16'hFFFF);
    print_stats();
    final_sweep();
  endtask
