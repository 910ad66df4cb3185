// I/O port tests, included inside tb_top

  // Drain with the retirement bound as the limit, so a hang ends the test
  task automatic io_drain();
    wait_idle(4 * longint'(watchdog_bound()));
  endtask

  // Random core and I/O traffic over one small hot set
  task automatic t_random_io();
    longint lines[$];
    longint spread[$];
    bit [31:0] io_mask;
    int slice;
    int set;
    int rate;
    int first_way;
    rate = 5;
    void'($value$plusargs("error_pct=%d", rate));
    for (int c = 0; c < CORES; c++) begin
      l2_backpressure(c);
      l2_cfg[c].noisy_pct = 50;
    end
    set_memory(0, 10, 120, 40, 0, 0);
    start_test();

    // Two I/O ways at random places, or one
    first_way = $urandom_range(WAYS - 1);
    io_mask = 32'(1) << first_way;
    if ($urandom_range(3) != 0) io_mask |= 32'(1) << ((first_way + 1 + $urandom_range(WAYS - 2)) % WAYS);
    apb_write(REG_IO_MASK, io_mask);

    // Twelve lines of one set and six spread over the slices
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    set_lines(slice, set, 12, lines);
    private_lines(0, 6, spread);
    foreach (spread[k]) lines.push_back(spread[k]);

    set_errors(rate, 0);
    u_io.errors_allowed = 1'b1;
    u_io.hot            = lines;
    u_io.issue_pct      = 25;
    u_io.write_pct      = 50;
    u_io.full_line_pct  = 35;
    u_io.id_count       = 6;
    u_io.refused_pct    = 3;
    u_io.bready_pct     = 70;
    u_io.rready_pct     = 70;
    for (int c = 0; c < CORES; c++) l2_hot[c] = lines;
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    wait_cycles(traffic_cycles / 4);
    u_io.random_on = 1'b0;
    random_traffic(1'b0);
    io_drain();
    set_errors(0, 0);

    u_io.print_stats();
    print_stats();
    $display("I/O mask %04h, slice %0d set %0d, memory read error rate %0d%%", io_mask, slice, set,
             rate);
    if (u_io.line_writes == 0 || u_io.line_reads == 0 || u_io.full_line_writes == 0)
      tb_error("the random phase made no I/O line read, write or full-line write");
    if (rate > 0 && g_mem[0].u_mem.read_errors + g_mem[1].u_mem.read_errors == 0)
      tb_error("no memory read error was injected");
    final_sweep();
  endtask

  // Reset in mid I/O and core traffic, then a read and a write that are
  // valid in the first cycle after the reset
  task automatic t_io_reset_mid();
    longint lines[$];
    longint fresh[$];
    longint valid_cycle;
    longint accepted_ar;
    longint accepted_aw;
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();

    for (int round = 0; round < 3; round++) begin
      private_lines(round % CORES, 16, lines);
      u_io.hot           = lines;
      u_io.write_pct     = 50;
      u_io.full_line_pct = 30;
      u_io.id_count      = 4;
      u_io.issue_pct     = 40;
      u_io.bready_pct    = 60;
      u_io.rready_pct    = 60;
      for (int c = 0; c < CORES; c++) l2_hot[c] = lines;
      random_traffic(1'b1);
      u_io.random_on = 1'b1;
      wait_cycles(1000 + $urandom_range(700));
      if (u_io.writes_open.size() + u_io.reads_open.size() == 0)
        tb_error($sformatf("round %0d: no I/O burst open when the reset came", round));

      // The whole block, the cores, the memory and the I/O master drop everything
      @(posedge clk);
      rst <= 1'b1;
      random_traffic(1'b0);
      u_io.random_on = 1'b0;
      for (int c = 0; c < CORES; c++) l2_ops[c].delete();
      ref_running = 1'b0;
      repeat (3) @(posedge clk);
      if (io_bvalid || io_rvalid) tb_error("BVALID or RVALID high in reset");
      hyl_ref_init(INCLUSIVE, tb_seed + 1 + round, watchdog_bound());
      hyl_ref_io_watch();
      all_lines.delete();
      line_known.delete();
      u_io.touched.delete();

      // Queued in reset, driven from the first cycle after it
      private_lines((round + 1) % CORES, 4, fresh);
      u_io.keep_in_reset = 1'b1;
      u_io.write(round, addr_of(fresh[0]), 1, 5);
      u_io.read(round + 1, addr_of(fresh[1]), 1, 5);
      @(posedge clk);
      if (io_bvalid || io_rvalid) tb_error("BVALID or RVALID high in reset");
      rst <= 1'b0;
      ref_running = 1'b1;
      @(posedge clk);
      u_io.keep_in_reset = 1'b0;
      @(posedge clk);
      valid_cycle = cycle;
      if (!(io_awvalid && io_wvalid && io_arvalid))
        tb_error($sformatf("round %0d: AWVALID %0d WVALID %0d ARVALID %0d in the first cycle after reset",
                           round, io_awvalid, io_wvalid, io_arvalid));

      // Held until initialization ends, then accepted
      accepted_ar = -1;
      accepted_aw = -1;
      while (accepted_ar < 0 || accepted_aw < 0) begin
        if (io_arvalid && io_arready && accepted_ar < 0) accepted_ar = cycle;
        if (io_awvalid && io_awready && accepted_aw < 0) accepted_aw = cycle;
        if (cycle - valid_cycle > 4 * INIT_CYCLES + 1000) begin
          tb_error($sformatf("round %0d: the first read or write was not accepted after reset",
                             round));
          break;
        end
        @(posedge clk);
      end
      $display("round %0d: first AR accepted %0d cycles and first AW %0d cycles after reset, first core credit at %0d",
               round, accepted_ar - reset_release, accepted_aw - reset_release,
               init_cycle - reset_release);
      if (accepted_ar - reset_release < INIT_CYCLES || accepted_aw - reset_release < INIT_CYCLES)
        tb_error($sformatf("round %0d: a burst was accepted inside the %0d-cycle initialization",
                           round, INIT_CYCLES));
      wait_init();
      io_drain();

      // The write is visible, and the lines before the reset are usable
      io_read_back(fresh[0:0], 7);
      push(round % CORES, make_op(OP_LOAD, fresh[0]));
      push((round + 1) % CORES, make_op(OP_STORE, fresh[1]));
      io_drain();
    end

    // Traffic again over the lines of the last round
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    wait_cycles(traffic_cycles / 4);
    u_io.random_on = 1'b0;
    random_traffic(1'b0);
    io_drain();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Design review row 2: an I/O read of an owned line leaves the owner in
  // the vector, also when the owner then stores or writes the line back
  task automatic t_io_snponce_owner();
    longint lines[$];
    longint requests;
    longint snoops;
    longint once;
    int owner;
    start_test();

    // M and E owners, then another core's read, then a read of a shared line
    private_lines(0, 8, lines);
    foreach (lines[k]) begin
      owner = k % 4;
      if (k % 2 == 0) push(owner, make_op(OP_STORE, lines[k]));
      else push(owner, make_op(OP_LOAD, lines[k]));
      wait_idle();
      once = l2_stat[owner].snoops_once;
      u_io.read(k, addr_of(lines[k]), 1, 5);
      wait_idle();
      if (l2_stat[owner].snoops_once != once + 1)
        tb_error($sformatf("line %0h: no SnpOnce to owner %0d", lines[k], owner));
      requests = l2_stat[owner].requests;
      push(owner, make_op(OP_STORE, lines[k]));
      wait_idle();
      if (l2_stat[owner].requests != requests)
        tb_error($sformatf("line %0h: owner %0d lost its copy to an I/O read", lines[k], owner));
      snoops = l2_stat[owner].snoops;
      push(owner + 4, make_op(OP_LOAD, lines[k]));
      wait_idle();
      if (l2_stat[owner].snoops == snoops)
        tb_error($sformatf("line %0h: core %0d's read did not snoop owner %0d", lines[k],
                           owner + 4, owner));
      once = sum_stat("snoops_once");
      u_io.read(k, addr_of(lines[k]), 1, 5);
      wait_idle();
      if (sum_stat("snoops_once") != once)
        tb_error($sformatf("line %0h: SnpOnce without an exclusive owner", lines[k]));
    end

    // The owner's WriteBack after the read is still the owner's
    private_lines(1, 8, lines);
    foreach (lines[k]) begin
      owner = k % 4;
      push(owner, make_op(OP_STORE, lines[k]));
      wait_idle();
      u_io.read(k, addr_of(lines[k]), 1, 5);
      wait_idle();
      push(owner, make_op(OP_EVICT, lines[k], AFTER_KEEP, 1'b1));
      wait_idle();
      push(owner + 4, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
    end

    // The read meets the owner's store and WriteBack at a sweep of offsets
    for (int offset = 0; offset < 16; offset++) begin
      owner = offset % 4;
      push(owner, make_op(OP_STORE, lines[offset % 8]));
      wait_idle();
      push(owner, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
      push(owner, make_op(OP_STORE, lines[offset % 8]));
      push(owner, make_op(OP_EVICT, lines[offset % 8], AFTER_KEEP, 1'b1));
      u_io.read(offset, addr_of(lines[offset % 8]), 1, 5);
      wait_idle();
      push(owner + 4, make_op(OP_LOAD, lines[offset % 8], AFTER_DROP));
      wait_idle();
    end
    print_stats();
    if (sum_stat("once_on_m") < 8) tb_error("fewer than 8 SnpOnce met a line in M");
    final_sweep();
  endtask

  // Design review row 3: I/O writes of one ID or many IDs compete for the
  // two I/O ways of a set with core misses to the same set
  task automatic io_ways_round(int slice, int set, int ids, bit partial, int offset);
    longint lines[$];
    io_burst_t burst;
    set_lines(slice, set, 12, lines);

    // Core 0 holds one way with a read whose CompAck waits
    l2_cfg[0].hold_compacks = 1'b1;
    push(0, make_op(OP_LOAD, lines[0], AFTER_DROP));
    wait_grants(0, l2_stat[0].grants + 1, "core 0's read");
    for (int k = 0; k < 8; k++) begin
      burst = u_io.make_burst(1'b1, (ids == 1) ? 5 : k % ids, addr_of(lines[1+k]),
                              partial ? 0 : 1, 5);
      u_io.push(burst);
    end
    for (int c = 1; c < 4; c++) begin
      push(c, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset * c));
      push(c, make_op(OP_LOAD, lines[8+c], AFTER_DROP));
    end
    wait_cycles(40 + 10 * offset);
    l2_cfg[0].hold_compacks = 1'b0;
    io_drain();
    io_read_back(lines[1:8], 9);
  endtask

  task automatic t_io_ways_deadlock();
    bit [31:0] masks[3];
    longint lines[$];
    int slice;
    int set;
    masks[0] = 32'h0000_0003;
    masks[1] = 32'h0000_8001;
    masks[2] = 32'h0000_0180;
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 1);
    for (int round = 0; round < 12; round++) begin
      apb_write(REG_IO_MASK, masks[round % 3]);
      // Core fills share the I/O ways in half of the rounds
      apb_write(REG_COS_MASK, (round % 2 == 0) ? masks[round % 3] : 32'h0000_FFFF);
      io_ways_round(slice, set, (round % 4 < 2) ? 1 : 8, round % 3 == 1, round % 5);
    end
    $display("directed rounds done at cycle %0d", cycle);

    // Random writes and reads of many IDs with core misses on the set
    apb_write(REG_IO_MASK, masks[0]);
    apb_write(REG_COS_MASK, masks[0]);
    set_lines(slice, set, 24, lines);
    u_io.issue_pct = 40;
    io_random_phase(lines, 70, 40, 8);
    apb_write(REG_COS_MASK, 32'h0000_FFFF);
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Design review row 15: a partial write whose current line fails is
  // cancelled, answered SLVERR and leaves the line as it was
  task automatic t_io_partial_read_fail();
    longint lines[$];
    longint pair[$];
    io_burst_t burst;
    longint line;
    start_test();
    private_lines(0, 8, lines);
    // I/O reads teach the model the memory contents without filling the LLC
    io_read_back(lines, 2);

    // One line, a few bytes
    foreach (lines[k]) begin
      fail_next_read(lines[k]);
      burst = u_io.make_burst(1'b1, k, addr_of(lines[k], 4 * k), 0, 2);
      burst.expect_error = 1'b1;
      u_io.push(burst);
    end
    io_drain();
    if (u_io.cancelled_writes != lines.size())
      tb_error($sformatf("%0d of %0d single-line writes cancelled", u_io.cancelled_writes,
                         lines.size()));

    // The same ID writes the line again, and this time it is merged
    foreach (lines[k]) begin
      burst = u_io.make_burst(1'b1, k, addr_of(lines[k], 'h10), 1, 3);
      u_io.push(burst);
    end
    io_drain();
    io_read_back(lines, 3);

    // A burst over two lines where only the first line's read fails: SLVERR,
    // and the second line is written
    for (int k = 0; k < 8; k++) begin
      line = (lines[k] & ~longint'(1)) ^ longint'(64 * (k + 1));
      pair.delete();
      pair.push_back(line);
      pair.push_back(line + 1);
      remember(pair[0]);
      remember(pair[1]);
      io_read_back(pair, 4);
      fail_next_read(pair[0]);
      burst = u_io.make_burst(1'b1, 8 + k % 4, addr_of(pair[0], 'h20), 1, 5);
      burst.strb[1] = 32'h0000_FFFF;
      burst.expect_error = 1'b1;
      u_io.push(burst);
      io_drain();
      io_read_back(pair, 4);
    end
    if (u_io.cancelled_writes != 2 * lines.size())
      tb_error($sformatf("%0d of %0d writes with a failed line cancelled", u_io.cancelled_writes,
                         2 * lines.size()));
    foreach (lines[k]) push(k % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();
    u_io.print_stats();
    final_sweep();
  endtask

  // A partial write to a line held M merges into the owner's dirty data
  task automatic io_partial_burst(int shape, int id, longint line);
    io_burst_t burst;
    case (shape)
      0: burst = u_io.make_burst(1'b1, id, addr_of(line, 'h5), 0, 0);
      1: begin
        burst = u_io.make_burst(1'b1, id, addr_of(line, 'h20), 0, 5);
        burst.strb[0] = 32'hA5A5_0F0F;
      end
      2: begin
        burst = u_io.make_burst(1'b1, id, addr_of(line), 1, 5);
        burst.strb[1] = 32'h7FFF_FFFF;
      end
      3: begin
        burst = u_io.make_burst(1'b1, id, addr_of(line), 1, 5);
        burst.strb[0] = '0;
        burst.strb[1] = '0;
      end
      default: burst = u_io.make_burst(1'b1, id, addr_of(line, 'h18), 3, 3, 2);
    endcase
    u_io.push(burst);
  endtask

  task automatic t_io_partial_owner_m();
    longint lines[$];
    longint requests;
    longint on_m;
    longint hits;
    int owner;
    start_test();

    // Every shape against an owner in M, then the owner must miss
    private_lines(0, 20, lines);
    foreach (lines[k]) begin
      owner = k % CORES;
      push(owner, make_op(OP_STORE, lines[k]));
      wait_idle();
      on_m = l2_stat[owner].snoops_on_m;
      io_partial_burst(k % 5, k % 4, lines[k]);
      io_drain();
      if (l2_stat[owner].snoops_on_m != on_m + 1)
        tb_error($sformatf("line %0h: the write did not snoop owner %0d in M", lines[k], owner));
      requests = l2_stat[owner].requests;
      push(owner, make_op(OP_LOAD, lines[k]));
      wait_idle();
      if (l2_stat[owner].requests != requests + 1)
        tb_error($sformatf("line %0h: owner %0d kept its copy after the write", lines[k], owner));
    end

    // The owner's WriteBack sits in its buffer when the write arrives
    for (int k = 0; k < 10; k++) begin
      owner = k % 4;
      hits = l2_stat[owner].wb_buffer_hits;
      push(owner, make_op(OP_STORE, lines[k]));
      wait_idle();
      l2_cfg[owner].hold_evictions = 1'b1;
      push(owner, make_op(OP_EVICT, lines[k], AFTER_KEEP, 1'b1));
      wait_cycles(10);
      io_partial_burst(k % 5, 1, lines[k]);
      wait_io("partial write against a held WriteBack", 4 * longint'(watchdog_bound()));
      l2_cfg[owner].hold_evictions = 1'b0;
      wait_idle();
      if (l2_stat[owner].wb_buffer_hits == hits)
        tb_error($sformatf("line %0h: the write's snoop did not reach the writeback buffer",
                           lines[k]));
      push(owner + 4, make_op(OP_LOAD, lines[k], AFTER_DROP));
      wait_idle();
    end

    // The owner stores again at a sweep of offsets around the write
    for (int offset = 0; offset < 20; offset++) begin
      owner = offset % CORES;
      push(owner, make_op(OP_STORE, lines[offset]));
      wait_idle();
      push(owner, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, offset));
      push(owner, make_op(OP_STORE, lines[offset]));
      io_partial_burst(offset % 5, 2, lines[offset]);
      wait_idle();
      push((owner + 3) % CORES, make_op(OP_LOAD, lines[offset], AFTER_DROP));
      wait_idle();
    end

    // One burst over two lines, each held M by another core
    for (int k = 0; k < 8; k++) begin
      longint pair[$];
      io_burst_t burst;
      pair.push_back((lines[k] & ~longint'(1)) ^ longint'(64 * (k + 1)));
      pair.push_back(pair[0] + 1);
      remember(pair[0]);
      remember(pair[1]);
      push(k % 4, make_op(OP_STORE, pair[0]));
      push(4 + k % 4, make_op(OP_STORE, pair[1]));
      wait_idle();
      burst = u_io.make_burst(1'b1, 3, addr_of(pair[0], 'h30), 3, 4);
      burst.strb[1] = 32'h0000_0F0F;
      burst.strb[2] = 32'hF0F0_0000;
      u_io.push(burst);
      io_drain();
      push((k + 2) % CORES, make_op(OP_LOAD, pair[0], AFTER_DROP));
      push((k + 2) % CORES, make_op(OP_LOAD, pair[1], AFTER_DROP));
      wait_idle();
    end
    print_stats();
    final_sweep();
  endtask

  // An I/O write that hits keeps its way whatever IO_MASK holds. One that
  // misses fills an I/O way and reads memory only when it is partial, and an
  // IoRead fills nothing.
  task automatic t_io_write_hit_way();
    longint lines[$];
    longint fresh[$];
    longint reads_before;
    int slice;
    int set;
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 2);
    apb_write(REG_IO_MASK, 32'h0000_0003);
    apb_write(REG_COS_MASK, 32'h0000_FFFC);

    // Fourteen core lines fill ways 2 to 15 and are dropped by the cores
    set_lines(slice, set, 14, lines);
    foreach (lines[k]) push(k % CORES, make_op(OP_LOAD, lines[k], AFTER_DROP));
    wait_idle();

    // Full and partial writes that hit: no memory read, nothing replaced
    reads_before = memory_reads();
    foreach (lines[k]) begin
      if (k % 2 == 0) u_io.write(k % 4, addr_of(lines[k]), 1, 5);
      else u_io.write(k % 4, addr_of(lines[k], 4 * k), 0, 2);
    end
    io_drain();
    if (memory_reads() != reads_before)
      tb_error($sformatf("I/O writes that hit made %0d memory reads", memory_reads() - reads_before));
    expect_resident(0, lines, 1'b1, "line after an I/O write hit");

    // Misses into the two empty I/O ways
    set_lines(slice, set, 2, fresh);
    reads_before = memory_reads();
    u_io.write(1, addr_of(fresh[0]), 1, 5);
    io_drain();
    if (memory_reads() != reads_before)
      tb_error("a full-line I/O write that missed read memory");
    u_io.write(1, addr_of(fresh[1], 8), 0, 3);
    io_drain();
    if (memory_reads() != reads_before + 1)
      tb_error($sformatf("a partial I/O write that missed made %0d memory reads",
                         memory_reads() - reads_before));
    expect_resident(0, lines, 1'b1, "core line after two I/O write misses");
    expect_resident(0, fresh, 1'b1, "line written by an I/O write miss");

    // Reads of lines nobody holds go to memory every time
    set_lines(slice, set + 1, 4, fresh);
    for (int round = 0; round < 2; round++) begin
      reads_before = memory_reads();
      io_read_back(fresh, 5);
      if (memory_reads() != reads_before + 4)
        tb_error($sformatf("round %0d: four I/O line reads made %0d memory reads", round,
                           memory_reads() - reads_before));
    end
    final_sweep();
  endtask

  // Full-line INCR bursts of 512 bytes, back to back, over fresh lines
  task automatic io_stream(bit write, int bursts, output real bytes_per_cycle);
    longint base;
    longint start_cycle;
    longint end_cycle;
    longint beats;
    region++;
    base = longint'(region) << 20;
    for (int b = 0; b < bursts; b++) begin
      if (write) u_io.write(b % 4, addr_of(base + 8 * b), 15, 5);
      else u_io.read(b % 4, addr_of(base + 8 * b), 15, 5);
    end

    // From the first address handshake to the last R beat or B
    start_cycle = -1;
    end_cycle   = -1;
    beats       = 0;
    while (!u_io.idle()) begin
      @(posedge clk);
      if (start_cycle < 0 && ((io_arvalid && io_arready) || (io_awvalid && io_awready)))
        start_cycle = cycle;
      if (io_rvalid && io_rready) begin
        beats++;
        end_cycle = cycle;
      end
      if (io_wvalid && io_wready) beats++;
      if (io_bvalid && io_bready) end_cycle = cycle;
      if (start_cycle >= 0 && cycle - start_cycle > 64 * longint'(bursts) * 16 + 100000)
        $fatal(1, "I/O stream did not finish");
    end
    if (beats != 16 * longint'(bursts))
      tb_error($sformatf("%0d data beats for %0d bursts of 16", beats, bursts));
    bytes_per_cycle = real'(32 * beats) / real'(end_cycle - start_cycle + 1);
  endtask

  task automatic t_io_bandwidth();
    real read_rate;
    real write_rate;
    int bursts;
    bursts = 128;
    void'($value$plusargs("io_bursts=%d", bursts));
    set_memory(100, 100, 100, 100, 0, 0);
    start_test();
    u_io.bready_pct = 100;
    u_io.rready_pct = 100;
    io_stream(1'b0, bursts, read_rate);
    wait_idle();
    io_stream(1'b1, bursts, write_rate);
    wait_idle();

    // The written lines read back through the port, checked by the model.
    // The sweep leaves them out, so it stays short.
    for (int b = 0; b < bursts; b++) u_io.read(b % 4, addr_of((longint'(region) << 20) + 8 * b), 15, 5);
    io_drain();
    u_io.touched.delete();
    $display("MEASURE io_read_bytes_per_cycle=%0.2f", read_rate);
    $display("MEASURE io_read_pct=%0.1f", 100.0 * read_rate / 32.0);
    $display("MEASURE io_write_bytes_per_cycle=%0.2f", write_rate);
    $display("MEASURE io_write_pct=%0.1f", 100.0 * write_rate / 32.0);
    u_io.print_stats();
    final_sweep();
  endtask
