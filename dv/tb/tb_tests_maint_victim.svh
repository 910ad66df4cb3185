// Maintenance of a line that a miss is replacing, included inside tb_top

  localparam int VICTIM_FIRST_OFFSET = -40;
  localparam int VICTIM_LAST_OFFSET = 80;
  localparam int VICTIM_STEP = 5;
  localparam int VICTIM_FILLERS = 12;

  // Retirements from the hook wires of every slice

  typedef struct {
    longint cycle;
    int     slice;
    int     entry;
  } victim_retire_t;

  victim_retire_t victim_retires [$];

  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_victim_retire
    always @(posedge clk) begin
      if (!rst && dut.g_slice[s].u_slice.retire_valid) begin
        victim_retire_t record;
        record.cycle = cycle;
        record.slice = s;
        record.entry = int'(dut.g_slice[s].u_slice.retire_entry);
        victim_retires.push_back(record);
      end
    end
  end

  typedef enum int {
    VICTIM_LLC,
    VICTIM_FILTER
  } victim_e;

  int victim_rounds [2];
  int victim_met [2];
  int victim_held [2];

  // First commit of a line by an agent since a point of the commit log
  function automatic int victim_commit(longint line, int agent, int first);
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].line == line && commit_log[i].agent == agent) return i;
    return -1;
  endfunction

  function automatic longint victim_retired_after(commit_t record);
    foreach (victim_retires[k]) begin
      if (victim_retires[k].slice == record.slice && victim_retires[k].entry == record.entry &&
          victim_retires[k].cycle >= record.cycle)
        return victim_retires[k].cycle;
    end
    return -1;
  endfunction

  // Start a one-line range on the line, either `offset` cycles before the
  // holds are released (negative) or that many cycles after
  task automatic victim_maint(maint_op_t op, int offset, bit [CORES-1:0] snoop_holders,
                              bit memory_held);
    longint elapsed;
    longint bound;
    if (offset < 0) begin
      maint_start_cycle = -1;
      fork
        maint_run_bounded(op, elapsed, bound);
        begin
          while (maint_start_cycle < 0) @(posedge clk);
          wait_cycles(-offset);
          for (int c = 0; c < CORES; c++) if (snoop_holders[c]) l2_cfg[c].hold_snoops = 1'b0;
          if (memory_held) hold_memory_reads(1'b0);
        end
      join
    end else begin
      for (int c = 0; c < CORES; c++) if (snoop_holders[c]) l2_cfg[c].hold_snoops = 1'b0;
      if (memory_held) hold_memory_reads(1'b0);
      wait_cycles(offset);
      maint_run_bounded(op, elapsed, bound);
    end
  endtask

  // Checks of one round. The miss had chosen its victim before the start, so
  // a maintenance transaction of the victim line must commit after the miss,
  // and one that arrived before the miss committed met the victim handling.
  task automatic victim_check(victim_e kind, longint line, longint miss_line, int first, bit flush,
                              bit held, int expected_state[CORES], string what);
    longint single[$];
    int maint_index;
    int miss_index;
    int commits;

    wait_idle();
    commits = 0;
    for (int i = first; i < commit_log.size(); i++)
      if (commit_log[i].agent == `HYL_MAINT_AGENT) begin
        commits++;
        if (commit_log[i].line != line)
          tb_error($sformatf("%s: maintenance commit of line %0h outside the range", what,
                             commit_log[i].line));
        else if (commit_log[i].txn != (flush ? `HYL_TXN_MAINT_FLUSH : `HYL_TXN_MAINT_CLEAN))
          tb_error($sformatf("%s: maintenance commit of kind %0d", what, commit_log[i].txn));
      end
    if (commits != 1) tb_error($sformatf("%s: %0d maintenance commits of a one-line range", what, commits));
    maint_index = victim_commit(line, `HYL_MAINT_AGENT, first);
    miss_index  = victim_commit(miss_line, 1, first);
    if (miss_index < 0) tb_error($sformatf("%s: no commit of the miss", what));
    if (held && maint_index >= 0 && miss_index >= 0) begin
      longint retired;
      retired = victim_retired_after(commit_log[miss_index]);
      victim_held[kind]++;
      if (commit_log[maint_index].alloc_cycle < commit_log[miss_index].cycle) victim_met[kind]++;
      if (commit_log[maint_index].cycle <= commit_log[miss_index].cycle)
        tb_error($sformatf("%s: the maintenance transaction committed at cycle %0d, not after the miss at %0d",
                           what, commit_log[maint_index].cycle, commit_log[miss_index].cycle));
      $display("%s: maintenance arrived at %0d, committed at %0d, miss committed at %0d, retired at %0d",
               what, commit_log[maint_index].alloc_cycle, commit_log[maint_index].cycle,
               commit_log[miss_index].cycle, retired);
    end

    if (l2_state(1, miss_line) != ST_E)
      tb_error($sformatf("%s: core 1 holds the missed line in state %0d", what,
                         l2_state(1, miss_line)));
    single.push_back(line);
    check_memory(single, what);
    if (flush) begin
      check_flushed(single, what);
    end else begin
      for (int c = 0; c < CORES; c++)
        if (l2_state(c, line) != expected_state[c])
          tb_error($sformatf("%s: core %0d holds the line in state %0d after the clean, expected %0d",
                             what, c, l2_state(c, line), expected_state[c]));
    end
  endtask

  // LLC victim. Core 0 holds X, which sits in the one way that class 0 may
  // fill, and core 1 misses Y of the set, so X is Y's victim. Y's memory read
  // is held, and in the inclusive build so is core 0's answer to the SnpInv of
  // X, so X stays locked until both are let go.
  task automatic victim_llc_round(int slice, int set, int way, bit flush, bit dirty, int offset);
    longint lines[$];
    longint x;
    longint y;
    bit [CORES-1:0] holders;
    int expected[CORES];
    int first;
    int waited;
    longint grants;
    maint_op_t op;
    string what;

    what = $sformatf("LLC victim, slice %0d set %0d way %0d, %s of %s X at offset %0d", slice, set,
                     way, flush ? "flush" : "clean", dirty ? "M" : "E", offset);
    apb_write(REG_COS_MASK, 32'(1) << way);
    set_lines(slice, set, 2, lines);
    x = lines[0];
    y = lines[1];
    set_memory(10, 10, 10, 100, 0, 0);
    push(0, make_op(dirty ? OP_STORE : OP_LOAD, x));
    wait_idle();
    set_memory(60, 60, 60, 100, 0, 0);

    holders = '0;
    holders[0] = 1'b1;
    l2_cfg[0].hold_snoops = 1'b1;
    hold_memory_reads(1'b1);
    grants = l2_stat[1].grants;
    first = commit_log.size();
    push(1, make_op(OP_LOAD, y));
    for (waited = 0; waited < 1000 && read_position(y) < 0; waited++) @(posedge clk);
    if (read_position(y) < 0) tb_error($sformatf("%s: Y's memory read did not leave", what));
    if (INCLUSIVE) begin
      for (waited = 0; waited < 1000 && g_core[0].u_l2.snp_buffer.size() == 0; waited++)
        @(posedge clk);
      if (g_core[0].u_l2.snp_buffer.size() == 0)
        tb_error($sformatf("%s: core 0 got no SnpInv for X", what));
    end
    wait_cycles(4);
    if (l2_stat[1].grants != grants)
      tb_error($sformatf("%s: Y was granted before its memory data arrived", what));

    op = maint_range(flush, x, x);
    victim_maint(op, offset, holders, 1'b1);
    wait_grants(1, grants + 1, {what, ": Y's grant"});

    // Y's back-invalidation takes X from core 0 in the inclusive build only
    expected = '{default: ST_I};
    if (!INCLUSIVE) expected[0] = dirty ? ST_M : ST_E;
    victim_rounds[VICTIM_LLC]++;
    victim_check(VICTIM_LLC, x, y, first, flush, 1'b1, expected, what);
  endtask

  // Filter victim. Cores 2 to 7 hold twelve lines of one set, filled through
  // one LLC way, so all but the last are held outside the LLC and the filter
  // set is full. Core 1's miss R then back-invalidates one of them, V, whose
  // holder sits on the SnpInv. R may fill every way or only the fillers' way.
  // In the inclusive build a one-way R back-invalidates the last filler as an
  // LLC victim, and an R with every way takes an empty way and needs no victim.
  task automatic victim_filter_round(int slice, int set, int way, bit flush, bit dirty,
                                     bit one_way, int offset);
    longint lines[$];
    longint fillers[$];
    longint request;
    longint victim;
    bit [CORES-1:0] holders;
    int expected[CORES];
    int holder;
    int first;
    int snooped;
    longint grants;
    bit expect_victim;
    bit found;
    maint_op_t op;
    string what;

    what = $sformatf("filter victim, slice %0d set %0d way %0d, R %s, %s of %s V at offset %0d",
                     slice, set, way, one_way ? "in that way" : "in any way",
                     flush ? "flush" : "clean", dirty ? "M" : "E", offset);
    set_lines(slice, set, VICTIM_FILLERS + 1, lines);
    request = lines[VICTIM_FILLERS];
    apb_write(REG_COS_MASK + 4, 32'(1) << way);
    for (int c = 2; c < CORES; c++) l2_cfg[c].cos = 1;
    set_memory(10, 10, 10, 100, 0, 0);
    for (int k = 0; k < VICTIM_FILLERS; k++) begin
      fillers.push_back(lines[k]);
      push(2 + k % 6, make_op(dirty ? OP_STORE : OP_LOAD, lines[k]));
      push(2 + k % 6, make_op(OP_WAIT_IDLE));
    end
    wait_idle();
    set_memory(60, 60, 60, 100, 0, 0);
    for (int c = 2; c < CORES; c++) l2_cfg[c].cos = 0;

    apb_write(REG_COS_MASK, one_way ? 32'(1) << way : 32'hFFFF);
    holders = '0;
    for (int c = 2; c < CORES; c++) begin
      holders[c] = 1'b1;
      l2_cfg[c].hold_snoops = 1'b1;
    end
    expect_victim = !INCLUSIVE || one_way;
    grants  = l2_stat[1].grants;
    first   = commit_log.size();
    snooped = corner_snoops.size();
    push(1, make_op(OP_LOAD, request));

    // V is the filler that R's SnpInv goes to
    found  = 1'b0;
    victim = fillers[VICTIM_FILLERS-1];
    holder = 2 + (VICTIM_FILLERS - 1) % 6;
    for (int waited = 0; expect_victim && !found && waited < 1000; waited++) begin
      @(posedge clk);
      for (int i = snooped; i < corner_snoops.size(); i++) begin
        if (line_in(corner_snoops[i].line, fillers, 0)) begin
          found  = 1'b1;
          victim = corner_snoops[i].line;
          holder = corner_snoops[i].core;
          break;
        end
      end
    end
    if (expect_victim && !found) tb_error($sformatf("%s: R's miss snooped no filler", what));
    wait_cycles(4);
    if (found && l2_stat[1].grants != grants)
      tb_error($sformatf("%s: R was granted before V's holder answered", what));

    op = maint_range(flush, victim, victim);
    victim_maint(op, offset, holders, 1'b0);
    wait_grants(1, grants + 1, {what, ": R's grant"});

    expected = '{default: ST_I};
    if (!found) expected[holder] = dirty ? ST_M : ST_E;
    victim_rounds[VICTIM_FILTER]++;
    victim_check(VICTIM_FILTER, victim, request, first, flush, found, expected, what);
  endtask

  task automatic t_maint_victim_lock();
    int slice;
    int set;
    int round;
    // Fixed memory latency, so each offset lands at the same point of the
    // miss. The lines are set up with a shorter one to save time.
    set_memory(60, 60, 60, 100, 0, 0);
    start_test();
    victim_rounds = '{0, 0};
    victim_met    = '{0, 0};
    victim_held   = '{0, 0};
    slice = $urandom_range(7);
    set   = $urandom_range((1 << `HYL_SET_W) - 64);
    round = 0;
    for (int offset = VICTIM_FIRST_OFFSET; offset <= VICTIM_LAST_OFFSET; offset += VICTIM_STEP) begin
      victim_llc_round((slice + round) % 8, set + round, $urandom_range(WAYS - 1), round[0], round[1],
                       offset);
      round++;
    end
    for (int offset = VICTIM_FIRST_OFFSET; offset <= VICTIM_LAST_OFFSET; offset += VICTIM_STEP) begin
      victim_filter_round((slice + round) % 8, set + round, $urandom_range(WAYS - 1), round[0],
                          round[1], round[2], offset);
      round++;
    end
    apb_write(REG_COS_MASK, 32'hFFFF);
    apb_write(REG_COS_MASK + 4, 32'hFFFF);

    $display("COVER maint_victim llc_rounds=%0d llc_met=%0d filter_rounds=%0d filter_victims=%0d filter_met=%0d",
             victim_rounds[VICTIM_LLC], victim_met[VICTIM_LLC], victim_rounds[VICTIM_FILTER],
             victim_held[VICTIM_FILTER], victim_met[VICTIM_FILTER]);
    if (3 * victim_met[VICTIM_LLC] < victim_rounds[VICTIM_LLC])
      tb_error($sformatf("only %0d of %0d maintenance transactions arrived while the LLC victim was held",
                         victim_met[VICTIM_LLC], victim_rounds[VICTIM_LLC]));
    if (3 * victim_met[VICTIM_FILTER] < victim_held[VICTIM_FILTER])
      tb_error($sformatf("only %0d of %0d maintenance transactions arrived while the victim's SnpInv was held",
                         victim_met[VICTIM_FILTER], victim_held[VICTIM_FILTER]));
    if (!INCLUSIVE && victim_held[VICTIM_FILTER] != victim_rounds[VICTIM_FILTER])
      tb_error("a filter round found no victim");
    print_stats();
    final_sweep();
  endtask
