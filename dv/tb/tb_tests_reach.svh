// I/O writes that must give back a held way, included inside tb_top

  localparam int REACH_ROUNDS = 8;

  // Cores 0 and 1 hold X, which only the filter remembers, and core 3 sits on
  // the CompAck of Z in the one way of class 1. An I/O write of X takes way 0
  // of IO_MASK and back-invalidates X, and IO_MASK moves to way 1 while the
  // holders sit on their SnpInv. Once they answer, the write must choose its
  // way again under the new mask, find it held and wait for core 3's CompAck.
  // In the inclusive build Y's miss back-invalidates X, so the write has no
  // holder and finishes in way 0.
  task automatic reach_held_way_round(int round);
    longint lines[$];
    longint parks_before;
    longint parks_after;
    longint grants;
    bit owner_m;
    bit full;
    int slice;
    int set;
    string what;

    owner_m = round[0];
    full    = !round[1];
    slice   = $urandom_range(7);
    set     = $urandom_range((1 << `HYL_SET_W) - 1);
    what    = $sformatf("round %0d (slice %0d set %0d, X %s, %s write)", round, slice, set,
                        owner_m ? "held M by core 0" : "shared by cores 0 and 1",
                        full ? "full" : "partial");
    set_lines(slice, set, 3, lines);

    // X leaves the LLC and stays with its holders
    apb_write(REG_COS_MASK, 32'h0004);
    apb_write(REG_COS_MASK + 4, 32'h0002);
    apb_write(REG_IO_MASK, 32'h0001);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    l2_cfg[3].cos = 1;
    if (owner_m) begin
      push(0, make_op(OP_STORE, lines[0]));
    end else begin
      push(0, make_op(OP_LOAD, lines[0]));
      push(1, make_op(OP_DELAY, 0, AFTER_KEEP, 1'b0, 40));
      push(1, make_op(OP_LOAD, lines[0]));
    end
    wait_idle();
    push(2, make_op(OP_LOAD, lines[1], AFTER_DROP));
    wait_idle();

    // Way 1 held by an open transaction
    grants = l2_stat[3].grants;
    l2_cfg[3].hold_compacks = 1'b1;
    push(3, make_op(OP_LOAD, lines[2]));
    wait_grants(3, grants + 1, {what, ": core 3's read of Z"});

    // Back-invalidation under the old mask, answered under the new one
    read_event(EVT_PARK, parks_before);
    l2_cfg[0].hold_snoops = 1'b1;
    l2_cfg[1].hold_snoops = 1'b1;
    u_io.write(round % 4, addr_of(lines[0]), full ? 1 : 0, 5);
    wait_cycles(60 + $urandom_range(40));
    apb_write(REG_IO_MASK, 32'h0002);
    wait_cycles($urandom_range(20));
    l2_cfg[0].hold_snoops = 1'b0;
    l2_cfg[1].hold_snoops = 1'b0;
    wait_cycles(300);
    read_event(EVT_PARK, parks_after);
    if (!INCLUSIVE && u_io.idle())
      tb_error($sformatf("%s: the I/O write finished while core 3 held the only way of IO_MASK",
                         what));
    if (!INCLUSIVE && parks_after == parks_before)
      tb_error($sformatf("%s: the I/O write did not park", what));

    // Core 3's retirement frees way 1
    l2_cfg[3].hold_compacks = 1'b0;
    wait_io({what, ": I/O write of X"}, 4 * longint'(watchdog_bound()));
    wait_idle();
    io_read_back(lines[0:0], round % 4);
    push(4, make_op(OP_LOAD, lines[0], AFTER_EVICT));
    wait_idle();
  endtask

  task automatic t_reach_held_way();
    set_memory(0, 10, 80, 70, 0, 0);
    start_test();
    for (int round = 0; round < REACH_ROUNDS; round++) reach_held_way_round(round);
    apb_write(REG_COS_MASK, 32'hFFFF);
    apb_write(REG_COS_MASK + 4, 32'hFFFF);
    reset_ways();
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask
