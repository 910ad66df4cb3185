// Waits that the coverage run missed in the non-inclusive build, included inside tb_top

  localparam int COVER_SNOOP_LINES = 64;

  longint cover_snoop_grants;
  longint cover_snoops_held;
  longint cover_snoop_parks;
  longint cover_maint_commits;
  longint cover_upgrade_comps;
  longint cover_io_waits;

  // Commits of one kind on the given lines, from one point of the log on
  function automatic longint commits_on(longint lines[$], int first, int txn);
    longint count;
    count = 0;
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].txn == txn && line_in(commit_log[i].line, lines, 0)) count++;
    return count;
  endfunction

  function automatic longint commit_cycle(longint line, int first, int txn);
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == line && commit_log[i].txn == txn) return commit_log[i].cycle;
    return -1;
  endfunction

  // Snoops that cores 0 to 3 have taken and not yet answered
  function automatic int snoops_waiting();
    return g_core[0].u_l2.snp_buffer.size() + g_core[1].u_l2.snp_buffer.size() +
        g_core[2].u_l2.snp_buffer.size() + g_core[3].u_l2.snp_buffer.size();
  endfunction

  // Snoop jobs of one slice pile up

  task automatic cover_snoop_queue(int slice);
    longint lines[$];
    longint release_cycle;
    int first;
    int base_set;
    longint parks_before;
    longint parks_after;
    region++;
    base_set = $urandom_range((1 << `HYL_SET_W) - COVER_SNOOP_LINES);
    for (int i = 0; i < COVER_SNOOP_LINES; i++) begin
      lines.push_back(make_line(slice, base_set + i, (longint'(region) << 14) | i));
      remember(lines[i]);
    end
    foreach (lines[i]) begin
      push(i % 4, make_op(OP_LOAD, lines[i]));
      push((i + 1) % 4, make_op(OP_LOAD, lines[i]));
    end
    wait_idle();

    // Sharers sit on their snoops, so every snoop credit to them is used up
    set_memory(400, 400, 400, 100, 0, 0);
    for (int c = 0; c < 4; c++) l2_cfg[c].hold_snoops = 1'b1;
    read_event(EVT_PARK, parks_before);
    first = commit_log.size();
    foreach (lines[i]) push(4 + i % 4, make_op(OP_STORE, lines[i]));
    for (int k = 0; k < 600; k++) begin
      @(posedge clk);
      if (snoops_waiting() > cover_snoops_held) cover_snoops_held = snoops_waiting();
    end
    release_cycle = cycle;
    for (int c = 0; c < 4; c++) l2_cfg[c].hold_snoops = 1'b0;
    wait_idle();
    read_event(EVT_PARK, parks_after);
    cover_snoop_parks += parks_after - parks_before;

    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].txn == `HYL_TXN_READ_UNIQUE && commit_log[i].cycle > release_cycle &&
          line_in(commit_log[i].line, lines, 0))
        cover_snoop_grants++;
    end
    if (commits_on(lines, first, `HYL_TXN_READ_UNIQUE) != lines.size())
      tb_error($sformatf("snoop queue: %0d of %0d ReadUniques committed",
                         commits_on(lines, first, `HYL_TXN_READ_UNIQUE), lines.size()));
    set_memory(0, 10, 80, 70, 0, 0);
  endtask

  // Maintenance meets an open transaction or a slow miss

  task automatic cover_maint_round(bit flush, bit range, bit hold_acks);
    longint lines[$];
    longint span[$];
    maint_op_t op;
    bit [31:0] status;
    int first;
    int set;

    // Misses that hold their ways, and in some rounds grants whose CompAck waits
    set_memory(500, 500, 500, 100, 0, 0);
    if (range) begin
      maint_lines(8, span);
      lines = span;
      op = maint_range(flush, span[0], span[$]);
    end else begin
      set = $urandom_range(MAINT_SETS - 1);
      set_lines($urandom_range(7), set, 6, lines);
      op = maint_set_way(flush, set, set);
    end
    first = commit_log.size();
    l2_cfg[1].hold_compacks = hold_acks;
    foreach (lines[k]) push(1 + k % 3, make_op((k % 2) ? OP_STORE : OP_LOAD, lines[k]));
    if (hold_acks) wait_grants(1, l2_stat[1].grants + 1, "held CompAck");
    else wait_cycles(60);

    maint_start(op);
    wait_cycles(300);
    l2_cfg[1].hold_compacks = 1'b0;
    maint_wait(op, maint_traffic_bound(op, lines.size()), status);
    wait_idle();

    for (int i = first; i < commit_log.size(); i++) begin
      longint core_commit;
      if (commit_log[i].txn != `HYL_TXN_MAINT_CLEAN && commit_log[i].txn != `HYL_TXN_MAINT_FLUSH)
        continue;
      if (!line_in(commit_log[i].line, lines, 0)) continue;
      core_commit = commit_cycle(commit_log[i].line, first, `HYL_TXN_READ_SHARED);
      if (core_commit < 0) core_commit = commit_cycle(commit_log[i].line, first, `HYL_TXN_READ_UNIQUE);
      if (core_commit >= 0 && core_commit >= maint_start_cycle && core_commit < commit_log[i].cycle)
        cover_maint_commits++;
    end
    set_memory(0, 10, 80, 70, 0, 0);
  endtask

  // Sharers upgrade while they still hold the line

  task automatic cover_upgrades();
    longint lines[$];
    longint comps;
    comps = 0;
    for (int c = 0; c < CORES; c++) comps -= l2_stat[c].comps;
    private_lines(0, 16, lines);
    foreach (lines[k]) begin
      push(k % 8, make_op(OP_LOAD, lines[k]));
      push((k + 3) % 8, make_op(OP_LOAD, lines[k]));
    end
    wait_idle();
    foreach (lines[k]) push((k + 3 * (k % 2)) % 8, make_op(OP_STORE, lines[k]));
    wait_idle();
    for (int c = 0; c < CORES; c++) comps += l2_stat[c].comps;
    cover_upgrade_comps += comps;
  endtask

  // An I/O write to a shared line while misses hold both I/O ways of its set

  task automatic cover_io_round(int slice, int set);
    longint lines[$];
    int first;
    longint io_commit;
    longint last_fill;
    set_lines(slice, set, 3, lines);

    // Class 1 fills only way 0, so the misses below push X out of the LLC
    apb_write(REG_COS_MASK + 4, 32'h0000_0001);
    apb_write(REG_IO_MASK, 32'h0000_0003);
    for (int c = 2; c < 6; c++) l2_cfg[c].cos = 1;
    push(2, make_op(OP_LOAD, lines[0]));
    push(3, make_op(OP_LOAD, lines[0]));
    wait_idle();

    apb_write(REG_COS_MASK + 4, 32'h0000_0003);
    set_memory(600, 600, 600, 100, 0, 0);
    first = commit_log.size();
    push(4, make_op(OP_LOAD, lines[1]));
    push(5, make_op(OP_LOAD, lines[2]));
    wait_cycles(40);
    u_io.write($urandom_range(7), addr_of(lines[0]), 1, 5);
    wait_io("I/O write behind slow misses", 4 * longint'(watchdog_bound()));
    wait_idle();

    io_commit = -1;
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == lines[0] && commit_log[i].agent == 8) io_commit = commit_log[i].cycle;
    last_fill = commit_cycle(lines[1], first, `HYL_TXN_READ_SHARED);
    if (commit_cycle(lines[2], first, `HYL_TXN_READ_SHARED) > last_fill)
      last_fill = commit_cycle(lines[2], first, `HYL_TXN_READ_SHARED);
    if (io_commit < 0) tb_error($sformatf("I/O write of %0h never committed", lines[0]));
    else if (last_fill >= 0 && io_commit > last_fill) cover_io_waits++;

    for (int c = 2; c < 6; c++) l2_cfg[c].cos = 0;
    apb_write(REG_COS_MASK + 4, 32'h0000_FFFF);
    set_memory(0, 10, 80, 70, 0, 0);
    push(6, make_op(OP_LOAD, lines[0], AFTER_DROP));
    wait_idle();
  endtask

  task automatic t_cover_noninc();
    int slice;
    int set;
    cover_snoop_grants  = 0;
    cover_snoops_held   = 0;
    cover_snoop_parks   = 0;
    cover_maint_commits = 0;
    cover_upgrade_comps = 0;
    cover_io_waits      = 0;
    start_test();
    slice = $urandom_range(7);

    for (int round = 0; round < 2; round++) cover_snoop_queue((slice + round) % 8);

    cover_maint_round(1'b0, 1'b0, 1'b1);
    cover_maint_round(1'b1, 1'b0, 1'b0);
    cover_maint_round(1'b0, 1'b1, 1'b1);
    cover_maint_round(1'b1, 1'b1, 1'b0);
    cover_maint_round(1'b1, 1'b0, 1'b1);
    cover_maint_round(1'b0, 1'b1, 1'b0);

    cover_upgrades();

    set = $urandom_range((1 << `HYL_SET_W) - 8);
    for (int round = 0; round < 4; round++) cover_io_round((slice + round) % 8, set + round);
    apb_write(REG_IO_MASK, 32'h0000_0003);

    $display("COVER snoop_queue_grants=%0d snoops_held_most=%0d parks=%0d", cover_snoop_grants,
             cover_snoops_held, cover_snoop_parks);
    $display("COVER maint_after_open_transaction=%0d", cover_maint_commits);
    $display("COVER upgrade_comp=%0d", cover_upgrade_comps);
    $display("COVER io_write_after_slow_misses=%0d", cover_io_waits);
    if (cover_snoop_grants == 0 || cover_snoops_held == 0 || cover_snoop_parks == 0)
      tb_error("no ReadUnique waited behind held snoops");
    if (cover_maint_commits == 0) tb_error("no maintenance transaction followed an open transaction");
    if (cover_upgrade_comps == 0) tb_error("no Upgrade was answered with Comp");
    if (cover_io_waits == 0) tb_error("no I/O write waited for the misses holding its ways");
    print_stats();
    final_sweep();
  endtask
