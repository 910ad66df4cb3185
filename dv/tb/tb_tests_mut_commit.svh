// Upgrades of lines that only the requester still holds, included inside tb_top

  typedef struct {
    longint cycle;
    int     slice;
    longint line;
    int     agent;
    int     grant;
    int     presence;
    bit     excl;
  } upgrade_commit_t;

  upgrade_commit_t upgrade_commits[$];

  // Upgrade commits with the fields that the commit log leaves out
  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_upgrade_hook
    always @(posedge clk) begin
      if (!rst && dut.g_slice[s].u_slice.commit_valid &&
          dut.g_slice[s].u_slice.commit_txn == `HYL_TXN_UPGRADE) begin
        upgrade_commit_t record;
        record.cycle    = cycle;
        record.slice    = s;
        record.line     = longint'(dut.g_slice[s].u_slice.commit_line);
        record.agent    = int'(dut.g_slice[s].u_slice.commit_agent);
        record.grant    = int'(dut.g_slice[s].u_slice.commit_grant);
        record.presence = int'(dut.g_slice[s].u_slice.commit_presence);
        record.excl     = dut.g_slice[s].u_slice.commit_excl;
        upgrade_commits.push_back(record);
      end
    end
  end

  // Core r upgrades X after every other holder left it with EvictClean, so
  // the home finds r's bit set and no others. r must get Comp with E, no
  // snoop may go out, and the slice must report one Upgrade commit that
  // leaves r alone and exclusive, no later than the Comp reaches r.
  task automatic lone_upgrade(int slice, int set, int requester, int others, bit requester_first);
    longint lines[$];
    longint line;
    longint comps;
    longint upgrade_data;
    longint snoops;
    longint comp_cycle;
    int holders[$];
    int first;
    int seen;
    string what;

    set_lines(slice, set, 1, lines);
    line = lines[0];
    for (int k = 1; k <= others; k++) holders.push_back((requester + k) % CORES);
    what = $sformatf("slice %0d line %0h, core %0d upgrades after %0d %s", slice, line,
                     requester, others, requester_first ? "readers" : "earlier holders");

    // Share the line, E first then F to each later reader
    if (requester_first) begin
      push(requester, make_op(OP_LOAD, line));
      wait_idle();
    end
    foreach (holders[k]) begin
      push(holders[k], make_op(OP_LOAD, line));
      wait_idle();
    end
    if (!requester_first) begin
      push(requester, make_op(OP_LOAD, line));
      wait_idle();
    end
    if (l2_state(requester, line) != ST_S && l2_state(requester, line) != ST_F) begin
      tb_error($sformatf("%s: requester holds state %0d before its Upgrade", what,
                         l2_state(requester, line)));
      return;
    end

    // Every other holder leaves noisily
    foreach (holders[k]) push(holders[k], make_op(OP_EVICT, line, AFTER_KEEP, 1'b1));
    wait_idle();

    comps        = l2_stat[requester].comps;
    upgrade_data = l2_stat[requester].upgrade_data;
    snoops       = sum_stat("snoops");
    first        = upgrade_commits.size();
    push(requester, make_op(OP_STORE, line));
    comp_cycle = -1;
    for (int waited = 0; waited < 20000 && comp_cycle < 0; waited++) begin
      @(posedge clk);
      if (l2_stat[requester].comps != comps) comp_cycle = cycle;
      else if (l2_stat[requester].upgrade_data != upgrade_data) break;
    end
    wait_idle();

    // Answer at the core
    if (l2_stat[requester].comps != comps + 1)
      tb_error($sformatf("%s: %0d Comps instead of one", what, l2_stat[requester].comps - comps));
    if (l2_stat[requester].upgrade_data != upgrade_data)
      tb_error($sformatf("%s: answered with data", what));
    if (sum_stat("snoops") != snoops)
      tb_error($sformatf("%s: %0d snoops sent", what, sum_stat("snoops") - snoops));
    if (l2_state(requester, line) != ST_M)
      tb_error($sformatf("%s: requester holds state %0d after its store", what,
                         l2_state(requester, line)));

    // Commit report
    seen = 0;
    for (int i = first; i < upgrade_commits.size(); i++) begin
      upgrade_commit_t record;
      record = upgrade_commits[i];
      if (record.line != line) continue;
      seen++;
      if (record.slice != slice || record.agent != requester)
        tb_error($sformatf("%s: Upgrade commit on slice %0d by agent %0d", what, record.slice,
                           record.agent));
      if (record.grant != `HYL_GRANT_E)
        tb_error($sformatf("%s: Upgrade commit with grant %0d", what, record.grant));
      if (record.presence != (1 << requester) || !record.excl)
        tb_error($sformatf("%s: Upgrade commit leaves presence %02h exclusive %0d", what,
                           record.presence, record.excl));
      if (comp_cycle >= 0 && record.cycle > comp_cycle)
        tb_error($sformatf("%s: commit at cycle %0d after the Comp at cycle %0d", what,
                           record.cycle, comp_cycle));
    end
    if (seen != 1) tb_error($sformatf("%s: %0d Upgrade commits reported", what, seen));
  endtask

  task automatic t_lone_upgrade();
    int set;
    start_test();
    set = $urandom_range((1 << `HYL_SET_W) - 20);
    for (int round = 0; round < 16; round++) begin
      lone_upgrade(round % 8, set + round, $urandom_range(CORES - 1), 1 + round % 3, round < 8);
    end
    print_stats();
    final_sweep();
  endtask
