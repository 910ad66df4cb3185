// WriteBacks that meet a ReadShared's held way, included inside tb_top

  // Core 0 holds X in M and core 3 holds Z in M, both outside the LLC, and
  // COS_MASK[0] lets every fill take one way only, where Y now sits. Core 2
  // reads X, so its miss fills that way and snoops core 0, and the dirty
  // answer goes to memory through the way before core 2 is granted. Core 3's
  // WriteBack of Z needs the same way and is let go at an offset from the
  // release of the snoop, from 8 cycles before it to well after the grant. It
  // must wait until core 2's read has left the way. In the inclusive build the
  // misses back-invalidate X and Z, so the rounds have no owner to snoop and
  // no WriteBack to send.
  task automatic way_writeback_round(int slice, int set, int offset, ref int met);
    longint lines[$];
    longint x;
    longint z;
    longint settled[$];
    int reads[2];
    int writes[2];
    int waited;
    int way;
    int first;
    commit_t read;
    commit_t writeback;
    string what;

    way = $urandom_range(WAYS - 1);
    what = $sformatf("slice %0d set %0d way %0d, WriteBack of Z at offset %0d", slice, set, way,
                     offset);
    apb_write(REG_COS_MASK, 32'(1) << way);
    set_lines(slice, set, 3, lines);
    x = lines[0];
    z = lines[2];
    push(3, make_op(OP_STORE, z));
    wait_idle();
    push(0, make_op(OP_STORE, x));
    wait_idle();
    push(1, make_op(OP_LOAD, lines[1], AFTER_DROP));
    wait_idle();

    // Z's WriteBack waits in core 3's buffer
    l2_cfg[3].hold_evictions = 1'b1;
    push(3, make_op(OP_EVICT, z));
    for (waited = 0; waited < 2000 && l2_ops[3].size() > 0; waited++) @(posedge clk);
    if (waited == 2000) tb_error($sformatf("%s: core 3 did not take Z into its buffer", what));

    // Core 0 keeps the SnpShared until the WriteBack is lined up
    memory_marks(reads, writes);
    first = commit_log.size();
    l2_cfg[0].hold_snoops = !INCLUSIVE;
    push(2, make_op(OP_LOAD, x));
    if (!INCLUSIVE) begin
      for (waited = 0; waited < 2000 && g_core[0].u_l2.snp_buffer.size() == 0; waited++)
        @(posedge clk);
      if (waited == 2000) tb_error($sformatf("%s: no snoop reached core 0", what));
      wait_cycles(4);
    end
    if (offset < 0) begin
      l2_cfg[3].hold_evictions = 1'b0;
      wait_cycles(-offset);
      l2_cfg[0].hold_snoops = 1'b0;
    end else begin
      l2_cfg[0].hold_snoops = 1'b0;
      wait_cycles(offset);
      l2_cfg[3].hold_evictions = 1'b0;
    end
    wait_idle();

    if (!INCLUSIVE && !memory_write_since(x, writes))
      tb_error($sformatf("%s: core 0's dirty data of X did not reach memory", what));
    if (!INCLUSIVE && l2_state(0, x) != ST_S)
      tb_error($sformatf("%s: core 0 holds X in state %0d after SnpShared", what,
                         l2_state(0, x)));
    settled.push_back(x);
    check_memory(settled, what);

    // A WriteBack that arrived before core 2's grant must commit after it
    read.cycle = -1;
    writeback.cycle = -1;
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].line == x && commit_log[i].txn == `HYL_TXN_READ_SHARED)
        read = commit_log[i];
      if (commit_log[i].line == z && commit_log[i].txn == `HYL_TXN_WRITE_BACK)
        writeback = commit_log[i];
    end
    if (!INCLUSIVE && (read.cycle < 0 || writeback.cycle < 0)) begin
      tb_error($sformatf("%s: no commit of core 2's read or of the WriteBack", what));
    end else if (!INCLUSIVE && writeback.alloc_cycle < read.cycle) begin
      met++;
      if (writeback.cycle <= read.cycle)
        tb_error($sformatf("%s: the WriteBack committed at cycle %0d, before the read at %0d",
                           what, writeback.cycle, read.cycle));
    end

    // Z must still be found with core 3's store, in the LLC or in memory
    push(4, make_op(OP_LOAD, z, AFTER_DROP));
    push(4, make_op(OP_LOAD, x, AFTER_DROP));
    push(4, make_op(OP_LOAD, lines[1], AFTER_DROP));
    wait_idle();
  endtask

  task automatic t_readshared_way_writeback();
    int slice;
    int set;
    int rounds;
    int met;
    // Fixed memory latency, so each offset lands at the same point of the pass sequence
    set_memory(60, 60, 60, 100, 0, 0);
    start_test();
    slice  = $urandom_range(7);
    set    = $urandom_range((1 << `HYL_SET_W) - 48);
    rounds = 0;
    met    = 0;
    for (int offset = -8; offset < 32; offset++) begin
      way_writeback_round(slice, set + rounds, offset, met);
      rounds++;
    end
    if (!INCLUSIVE) begin
      $display("%0d of %0d WriteBacks arrived before core 2's grant", met, rounds);
      if (met < 16) tb_error($sformatf("only %0d WriteBacks arrived before core 2's grant", met));
    end
    apb_write(REG_COS_MASK, 32'hFFFF);
    print_stats();
    final_sweep();
  endtask
