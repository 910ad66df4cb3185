// Held fill ways and cancelled I/O writes, included inside tb_top

  // Class 1 and the I/O port get the same single way
  task automatic single_way(int way);
    apb_write(REG_COS_MASK + 4, 32'(1) << way);
    apb_write(REG_IO_MASK, 32'(1) << way);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 1;
  endtask

  task automatic reset_ways();
    apb_write(REG_COS_MASK + 4, 32'h0000_FFFF);
    apb_write(REG_IO_MASK, 32'h0000_0003);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
  endtask

  function automatic void memory_marks(output int reads[2], output int writes[2]);
    reads[0]  = g_mem[0].u_mem.read_order.size();
    reads[1]  = g_mem[1].u_mem.read_order.size();
    writes[0] = g_mem[0].u_mem.write_order.size();
    writes[1] = g_mem[1].u_mem.write_order.size();
  endfunction

  function automatic bit memory_read_since(longint line, int reads[2]);
    return line_in(line, g_mem[0].u_mem.read_order, reads[0]) ||
        line_in(line, g_mem[1].u_mem.read_order, reads[1]);
  endfunction

  function automatic bit memory_write_since(longint line, int writes[2]);
    return line_in(line, g_mem[0].u_mem.write_order, writes[0]) ||
        line_in(line, g_mem[1].u_mem.write_order, writes[1]);
  endfunction

  // Core 0 holds X in M after its LLC copy went to Y, and core 2 reads X. The
  // dirty SnpShared data must reach memory. Core 3's miss on Z, or an I/O write
  // of Z, wants the same single way and arrives at an offset from core 0's
  // answer, so it meets the way while X's data goes through it. In the
  // inclusive build Y's miss back-invalidates X, so core 2 finds no owner.
  task automatic lost_dirty_round(int slice, int set, bit io_write, int offset);
    longint lines[$];
    longint single[$];
    int reads[2];
    int writes[2];
    int way;
    int waited;
    string what;
    way = $urandom_range(WAYS - 1);
    what = $sformatf("slice %0d set %0d way %0d, %s of Z at offset %0d", slice, set, way,
                     io_write ? "I/O write" : "read", offset);
    single_way(way);
    set_lines(slice, set, 3, lines);
    single.push_back(lines[0]);
    push(0, make_op(OP_STORE, lines[0]));
    wait_idle();
    push(1, make_op(OP_LOAD, lines[1], AFTER_DROP));
    wait_idle();

    // We hold the SnpShared in core 0 until the competitor is lined up
    memory_marks(reads, writes);
    l2_cfg[0].hold_snoops = !INCLUSIVE;
    push(2, make_op(OP_LOAD, lines[0]));
    if (!INCLUSIVE) begin
      for (waited = 0; waited < 2000 && g_core[0].u_l2.snp_buffer.size() == 0; waited++)
        @(posedge clk);
      if (waited == 2000) tb_error($sformatf("%s: no snoop reached core 0", what));
      wait_cycles(4);
    end
    if (io_write) begin
      l2_cfg[0].hold_snoops = 1'b0;
      wait_cycles(offset);
      u_io.write(offset % 4, addr_of(lines[2]), 1, 5);
    end else begin
      push(3, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
      push(3, make_op(OP_LOAD, lines[2], AFTER_DROP));
      l2_cfg[0].hold_snoops = 1'b0;
    end
    wait_idle();

    if (!INCLUSIVE && !memory_write_since(lines[0], writes))
      tb_error($sformatf("%s: core 0's dirty data of X did not reach memory", what));
    if (!INCLUSIVE && l2_state(0, lines[0]) != ST_S)
      tb_error($sformatf("%s: core 0 holds X in state %0d after SnpShared", what,
                         l2_state(0, lines[0])));
    check_memory(single, what);
    push(4, make_op(OP_LOAD, lines[0], AFTER_DROP));
    push(4, make_op(OP_LOAD, lines[2], AFTER_DROP));
    wait_idle();
  endtask

  task automatic t_readshared_lost_dirty();
    int slice;
    int set;
    int rounds;
    // Fixed memory latency, so each offset lands at the same point of the pass sequence
    set_memory(60, 60, 60, 100, 0, 0);
    start_test();
    slice  = $urandom_range(7);
    set    = $urandom_range((1 << `HYL_SET_W) - 80);
    rounds = 0;
    for (int offset = 0; offset < 64; offset += 2) begin
      lost_dirty_round(slice, set + rounds, 1'b0, offset);
      rounds++;
      lost_dirty_round(slice, set + rounds, 1'b1, offset);
      rounds++;
    end
    reset_ways();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // A partial I/O write of R that misses takes V's way as its victim, and
  // its line read fails, so it is cancelled. The way stays invalid, so a
  // later read of V must not hit it. V is held M or E, or was evicted clean,
  // and in every fourth round the read succeeds and the write commits.
  task automatic t_io_cancel_victim();
    longint lines[$];
    longint cancelled;
    io_burst_t burst;
    int reads[2];
    int writes[2];
    int slice;
    int set;
    bit fail;
    string what;
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 32);

    for (int round = 0; round < 16; round++) begin
      fail = (round % 4 != 3);
      what = $sformatf("round %0d (V %s, write %s)", round,
                       (round % 4 == 0) ? "M" : (round % 4 == 1) ? "E" : "evicted",
                       fail ? "cancelled" : "committed");
      single_way($urandom_range(WAYS - 1));
      set_lines((slice + round) % 8, set + round, 2, lines);
      push(0, make_op((round % 4 == 0) ? OP_STORE : OP_LOAD, lines[0]));
      wait_idle();
      if (round % 4 >= 2) begin
        push(0, make_op(OP_EVICT, lines[0], AFTER_KEEP, 1'b1));
        wait_idle();
      end

      cancelled = u_io.cancelled_writes;
      if (fail) fail_next_read(lines[1]);
      burst = u_io.make_burst(1'b1, round % 4, addr_of(lines[1], 8 * (round % 8)), 0, 3);
      burst.expect_error = fail;
      u_io.push(burst);
      wait_io({what, ": partial write of R"}, 4 * longint'(watchdog_bound()));
      wait_idle();
      if (u_io.cancelled_writes != cancelled + fail)
        tb_error($sformatf("%s: %0d writes cancelled", what, u_io.cancelled_writes - cancelled));

      // In the inclusive build V has no holder left, so it must come from memory
      memory_marks(reads, writes);
      push(4, make_op(OP_LOAD, lines[0], AFTER_DROP));
      wait_idle();
      if (INCLUSIVE && !memory_read_since(lines[0], reads))
        tb_error($sformatf("%s: V still hit in the LLC after the write took its way", what));
      push(4, make_op(OP_LOAD, lines[1], AFTER_DROP));
      wait_idle();
    end

    reset_ways();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask
