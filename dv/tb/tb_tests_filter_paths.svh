// I/O reads of lines that only the filter remembers, included inside tb_top

  // Core 0 reads X under a single way and core 1's miss on Y takes that way,
  // so in the non-inclusive build only the filter remembers core 0 as the
  // owner. Core 0 then drops X silently or keeps it in E. Either way its
  // SnpOnce answer has no data and the I/O read of X must go to memory. In
  // the inclusive build Y's miss back-invalidates X instead.
  task automatic t_filter_io_read_dropped();
    longint lines[$];
    int reads[2];
    int writes[2];
    int slice;
    int set;
    bit dropped;
    string what;
    set_memory(60, 60, 60, 100, 0, 0);
    start_test();
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 40);

    for (int round = 0; round < 32; round++) begin
      dropped = (round % 4 != 3);
      what = $sformatf("round %0d (X %s)", round, dropped ? "dropped" : "kept in E");
      single_way($urandom_range(WAYS - 1));
      set_lines((slice + round) % 8, set + round, 2, lines);
      push(0, make_op(OP_LOAD, lines[0], dropped ? AFTER_DROP : AFTER_KEEP));
      wait_idle();
      push(1, make_op(OP_LOAD, lines[1], AFTER_DROP));
      wait_idle();

      // A second read at a random offset meets the first one's memory read
      memory_marks(reads, writes);
      u_io.read(round % 4, addr_of(lines[0]), 1, 5);
      if (round % 2 == 1) begin
        wait_cycles($urandom_range(40));
        u_io.read((round + 1) % 4, addr_of(lines[0]), 0, 5);
      end
      wait_io({what, ": I/O read of X"}, 4 * longint'(watchdog_bound()));
      wait_idle();
      if (!INCLUSIVE && !memory_read_since(lines[0], reads))
        tb_error($sformatf("%s: the I/O read of X did not read memory", what));
      if (!INCLUSIVE && !dropped && l2_state(0, lines[0]) != ST_E)
        tb_error($sformatf("%s: core 0 holds X in state %0d after SnpOnce", what,
                           l2_state(0, lines[0])));

      // The line must still be coherent for the cores
      push(4, make_op(OP_STORE, lines[0], AFTER_EVICT));
      wait_idle();
      u_io.read(round % 4, addr_of(lines[0]), 1, 5);
      wait_io({what, ": I/O read of X after core 4's store"}, 4 * longint'(watchdog_bound()));
      wait_idle();
    end

    reset_ways();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask
