// One slice with every tracker entry busy, included inside tb_top

  localparam int SLICE_ENTRIES = 32;
  localparam int IO_BURSTS_OPEN = 16;
  localparam int REQUEST_DEPTH = 2;
  localparam int FULL_SETS = 8;
  localparam int FULL_WALK_SETS = 4;
  localparam int FULL_LINES_PER_CORE = 16;
  localparam int FULL_SHARED_LINES = 12;
  localparam int FULL_IO_LINES = 12;
  // Cycles with every entry busy that a phase must show
  localparam longint FULL_CYCLES_NEEDED = 1000;

  // Port counts of the slice under test, kept while full_counting is set

  int     full_slice = -1;
  bit     full_counting = 1'b0;
  int     full_first_commit;
  longint full_core_sent;
  longint full_core_taken;
  longint full_core_done;
  longint full_io_sent;
  longint full_io_done;
  longint full_io_reads;
  longint full_io_first_beats;
  longint full_io_w_beats;
  longint full_io_write_responses;
  longint full_open_most;
  longint full_taken_most;
  longint full_taken_cycle;
  int     full_taken_busy;
  longint full_open_cycles;
  longint full_io_reads_most;
  longint full_io_writes_most;
  bit     full_io_reads_over;
  longint full_requests     [8];
  longint full_writebacks;
  longint full_io_writes;
  bit     full_io_writes_over;

  // Tracker entries 0 to 31 of every slice, from the commit hooks. Only
  // these tests report a hook out of step, so the others are not changed.
  bit     full_entry_busy   [`HYL_NUM_SLICES][SLICE_ENTRIES];
  int     full_busy         [`HYL_NUM_SLICES];
  int     full_busy_most;
  longint full_busy_cycles;

  function automatic void full_counts_clear();
    full_core_sent      = 0;
    full_core_taken     = 0;
    full_core_done      = 0;
    full_io_sent        = 0;
    full_io_done        = 0;
    full_io_reads       = 0;
    full_io_first_beats = 0;
    full_io_w_beats     = 0;
    full_io_write_responses = 0;
    full_open_most      = 0;
    full_taken_most     = 0;
    full_taken_cycle    = 0;
    full_taken_busy     = 0;
    full_open_cycles    = 0;
    full_io_reads_most  = 0;
    full_io_writes_most = 0;
    full_io_reads_over  = 1'b0;
    full_io_writes_over = 1'b0;
    full_busy_most      = 0;
    full_requests       = '{default: 0};
    full_writebacks     = 0;
    full_io_writes      = 0;
    full_busy_cycles    = 0;
  endfunction

  function automatic longint full_open();
    return full_core_sent + full_io_sent - full_core_done - full_io_done;
  endfunction

  always @(posedge clk) begin
    if (!rst && full_counting) begin
      longint taken;
      longint reads_waiting;
      longint writes_waiting;
      for (int c = 0; c < CORES; c++) begin
        bit [`HYL_REQ_W-1:0]  request;
        bit [`HYL_SRSP_W-1:0] answer;
        request = core_req_flit[c*`HYL_REQ_W+:`HYL_REQ_W];
        answer  = core_srsp_flit[c*`HYL_SRSP_W+:`HYL_SRSP_W];
        if (core_ursp_valid[c] && core_ursp_flit[c*`HYL_URSP_W+:`HYL_URSP_OP_W] == `HYL_URSP_WRITE_BACK)
          full_writebacks++;
        if (core_req_valid[c]) begin
          full_requests[int'(request[`HYL_REQ_OP])]++;
          if (slice_of(longint'(request[`HYL_REQ_LINE])) == full_slice) full_core_sent++;
          else tb_error($sformatf("core %0d sent a request for line %0h outside slice %0d", c,
                                  request[`HYL_REQ_LINE], full_slice));
        end
        if (core_req_credit[c]) full_core_taken++;
        if (core_srsp_valid[c] && answer[`HYL_SRSP_KIND] == `HYL_SRSP_COMP_ACK &&
            int'(answer[`HYL_SRSP_SLICE]) == full_slice)
          full_core_done++;
      end

      // Every I/O burst of these tests is one line of the slice
      if (io_arvalid && io_arready) begin
        full_io_sent++;
        full_io_reads++;
      end
      if (io_rvalid && io_rready && io_rlast) begin
        full_io_done++;
        full_io_reads--;
      end
      if (io_awvalid && io_awready) begin
        full_io_sent++;
        full_io_writes++;
      end
      if (io_wvalid && io_wready) begin
        if (full_io_w_beats % 2 == 0) full_io_first_beats++;
        full_io_w_beats++;
      end
      if (io_bvalid && io_bready) begin
        full_io_done++;
        full_io_write_responses++;
      end

      // A request credit comes back when the slice input is free, which need
      // not mean that an entry is, so this count is reported and not checked
      taken = full_core_taken - full_core_done;
      if (taken > full_taken_most) begin
        full_taken_most  = taken;
        full_taken_cycle = cycle;
        full_taken_busy  = full_busy[full_slice];
      end

      reads_waiting  = full_io_reads;
      writes_waiting = full_io_first_beats - full_io_write_responses;
      if (reads_waiting > full_io_reads_most) full_io_reads_most = reads_waiting;
      if (writes_waiting > full_io_writes_most) full_io_writes_most = writes_waiting;
      if (reads_waiting > IO_BURSTS_OPEN && !full_io_reads_over) begin
        full_io_reads_over = 1'b1;
        tb_error($sformatf("%0d I/O read bursts accepted and waiting for R, limit %0d (the last ID %0h at %0h)",
                           reads_waiting, IO_BURSTS_OPEN, io_arid, io_araddr));
        u_io.report_open();
      end
      if (writes_waiting > IO_BURSTS_OPEN && !full_io_writes_over) begin
        full_io_writes_over = 1'b1;
        tb_error($sformatf("%0d I/O write bursts with data waiting for B, limit %0d",
                           writes_waiting, IO_BURSTS_OPEN));
        u_io.report_open();
      end

      if (full_open() > full_open_most) full_open_most = full_open();
      if (full_open() >= SLICE_ENTRIES) full_open_cycles++;
      if (full_busy[full_slice] > full_busy_most) full_busy_most = full_busy[full_slice];
      if (full_busy[full_slice] == SLICE_ENTRIES) full_busy_cycles++;
    end
  end

  for (genvar s = 0; s < `HYL_NUM_SLICES; s++) begin : g_entry_count
    always @(posedge clk) begin
      if (rst) begin
        full_busy[s] = 0;
        for (int e = 0; e < SLICE_ENTRIES; e++) full_entry_busy[s][e] = 1'b0;
      end else begin
        int entry;
        if (dut.g_slice[s].u_slice.retire_valid &&
            int'(dut.g_slice[s].u_slice.retire_entry) < SLICE_ENTRIES) begin
          entry = int'(dut.g_slice[s].u_slice.retire_entry);
          if (!full_entry_busy[s][entry] && full_slice >= 0)
            tb_error($sformatf("slice %0d retired tracker entry %0d, which was free", s, entry));
          if (full_entry_busy[s][entry]) full_busy[s]--;
          full_entry_busy[s][entry] = 1'b0;
        end
        if (dut.g_slice[s].u_slice.alloc_valid &&
            int'(dut.g_slice[s].u_slice.alloc_entry) < SLICE_ENTRIES) begin
          entry = int'(dut.g_slice[s].u_slice.alloc_entry);
          if (full_entry_busy[s][entry] && full_slice >= 0)
            tb_error($sformatf("slice %0d allocated tracker entry %0d, which was busy", s, entry));
          if (!full_entry_busy[s][entry]) full_busy[s]++;
          full_entry_busy[s][entry] = 1'b1;
        end
      end
    end
  end

  // Traffic

  bit full_io_on = 1'b0;

  // Deep L2 buffers, so each core can keep 24 requests open. Half the cores
  // drop their loads, which keeps requests coming, and the other half keep
  // them, which gives Upgrades.
  function automatic void full_setup();
    set_memory(0, 200, 400, 100, 0, 0);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_weight     = 45;
      l2_cfg[c].store_weight    = 35;
      l2_cfg[c].evict_weight    = 20;
      l2_cfg[c].noisy_pct       = 50;
      l2_cfg[c].load_after      = (c % 2 == 0) ? AFTER_DROP : AFTER_KEEP;
      l2_cfg[c].ddat_depth      = 48;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = 24;
      l2_cfg[c].delay_max       = (c < 4) ? 4 : 0;
    end
  endfunction

  // More lines than the ways of the sets in use, so most requests miss and wait for memory
  function automatic void full_lines(int slice, int first_set, ref longint io_lines[$]);
    longint hot[$];
    longint shared[$];
    region++;
    for (int k = 0; k < FULL_SHARED_LINES; k++) begin
      shared.push_back(make_line(slice, first_set + k % FULL_SETS,
                                 (longint'(region) << 14) | (longint'(CORES) << 8) | k));
      remember(shared[k]);
    end
    // The shared lines go in twice, so stores to S and F copies give Upgrades
    for (int c = 0; c < CORES; c++) begin
      hot = shared;
      foreach (shared[k]) hot.push_back(shared[k]);
      for (int k = 0; k < FULL_LINES_PER_CORE; k++) begin
        hot.push_back(make_line(slice, first_set + k % FULL_SETS,
                                (longint'(region) << 14) | (longint'(c) << 8) | k));
        remember(hot[$]);
      end
      l2_hot[c] = hot;
      l2_cfg[c].cos = -1;
    end
    io_lines = shared;
    for (int k = 0; k < FULL_IO_LINES; k++) begin
      io_lines.push_back(make_line(slice, first_set + k % FULL_SETS,
                                   (longint'(region) << 14) | (longint'(CORES + 1) << 8) | k));
      remember(io_lines[$]);
    end
  endfunction

  // One-line I/O bursts: reads, full writes and partial writes. A write's ID
  // follows its line, so two open writes of one line always share an ID.
  task automatic full_io_traffic(longint lines[$]);
    while (full_io_on) begin
      @(posedge clk);
      if (!full_io_on) break;
      if ($urandom_range(99) < 40) continue;
      if ($urandom_range(1)) begin
        if (u_io.reads_open.size() + u_io.ar_queue.size() < 20)
          u_io.read($urandom_range(7), lines[$urandom_range(lines.size() - 1)] << 6, 1, 5);
      end else if (u_io.writes_open.size() < 20) begin
        io_burst_t burst;
        int index;
        index = $urandom_range(lines.size() - 1);
        burst = u_io.make_burst(1'b1, index % 8, lines[index] << 6, 1, 5);
        if ($urandom_range(1)) burst.strb[$urandom_range(1)] = u_io.random_strobe();
        u_io.push(burst);
      end
    end
  endtask

  task automatic full_traffic_on(longint io_lines[$]);
    random_traffic(1'b1);
    full_io_on = 1'b1;
    fork
      full_io_traffic(io_lines);
    join_none
  endtask

  task automatic full_traffic_off();
    random_traffic(1'b0);
    full_io_on = 1'b0;
    wait_idle();
    wait_io_idle();
  endtask

  int full_req_credits[CORES];

  for (genvar c = 0; c < CORES; c++) begin : g_full_credits
    always @(posedge clk) full_req_credits[c] = g_core[c].u_l2.req_credits;
  end

  // Counting starts with nothing open and every request credit back at its core
  task automatic full_count_begin(int slice);
    for (int c = 0; c < CORES; c++) begin
      while (full_req_credits[c] < REQUEST_DEPTH) @(posedge clk);
    end
    full_slice = slice;
    full_counts_clear();
    full_first_commit = commit_log.size();
    full_counting = 1'b1;
  endtask

  task automatic full_wait_limit(string what, longint limit = 20000);
    longint start;
    start = cycle;
    while (full_busy[full_slice] < SLICE_ENTRIES) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: slice %0d never had every entry busy in %0d cycles", what,
                           full_slice, limit));
        return;
      end
    end
  endtask

  // Tracker transactions of one line commit in the order their entries were
  // taken, also for requests that waited outside a full slice
  function automatic void full_order_check(string what, int first);
    longint last_alloc[longint];
    int late;
    late = 0;
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].entry >= SLICE_ENTRIES) continue;
      if (last_alloc.exists(commit_log[i].line) &&
          commit_log[i].alloc_cycle < last_alloc[commit_log[i].line]) begin
        late++;
        if (late <= 4)
          tb_error($sformatf("%s: slice %0d entry %0d line %0h agent %0d txn %0d taken at cycle %0d committed after one taken at %0d",
                             what, commit_log[i].slice, commit_log[i].entry, commit_log[i].line,
                             commit_log[i].agent, commit_log[i].txn, commit_log[i].alloc_cycle,
                             last_alloc[commit_log[i].line]));
      end else begin
        last_alloc[commit_log[i].line] = commit_log[i].alloc_cycle;
      end
    end
    $display("%s: %0d commits checked for arrival order, %0d out of order", what,
             commit_log.size() - first, late);
  endfunction

  // The counts of one phase, and the checks once the traffic has drained
  function automatic void full_count_end(string what);
    full_counting = 1'b0;
    full_order_check(what, full_first_commit);
    $display("MEASURE %s_most_open=%0d cycles_at_limit=%0d", what, full_open_most,
             full_open_cycles);
    $display("MEASURE %s_most_taken=%0d at cycle %0d with %0d entries busy", what, full_taken_most,
             full_taken_cycle, full_taken_busy);
    $display("MEASURE %s_most_entries_busy=%0d cycles_all_busy=%0d", what, full_busy_most,
             full_busy_cycles);
    $display("MEASURE %s_io_most_reads_waiting=%0d io_most_writes_waiting=%0d", what,
             full_io_reads_most, full_io_writes_most);
    $display("%s: core requests %0d, CompAcks %0d, I/O bursts %0d, completions %0d", what,
             full_core_sent, full_core_done, full_io_sent, full_io_done);
    $display("%s: ReadShared %0d ReadUnique %0d Upgrade %0d WriteBack %0d, I/O reads %0d writes %0d",
             what, full_requests[`HYL_REQ_READ_SHARED], full_requests[`HYL_REQ_READ_UNIQUE],
             full_requests[`HYL_REQ_UPGRADE], full_writebacks, full_io_sent - full_io_writes,
             full_io_writes);
    if (full_requests[`HYL_REQ_READ_SHARED] == 0 || full_requests[`HYL_REQ_READ_UNIQUE] == 0 ||
        full_requests[`HYL_REQ_UPGRADE] == 0 || full_writebacks == 0 || full_io_writes == 0 ||
        full_io_sent == full_io_writes)
      tb_error($sformatf("%s: a kind of request is missing from the traffic", what));
    if (full_open_most < SLICE_ENTRIES)
      tb_error($sformatf("%s: at most %0d transactions open to slice %0d, the limit is %0d", what,
                         full_open_most, full_slice, SLICE_ENTRIES));
    if (full_busy_cycles < FULL_CYCLES_NEEDED)
      tb_error($sformatf("%s: every entry of slice %0d busy for %0d cycles, %0d needed", what,
                         full_slice, full_busy_cycles, FULL_CYCLES_NEEDED));
    if (full_open() != 0)
      tb_error($sformatf("%s: %0d transactions to slice %0d without a completion", what,
                         full_open(), full_slice));
    if (full_core_taken != full_core_sent)
      tb_error($sformatf("%s: %0d core requests sent, %0d request credits returned", what,
                         full_core_sent, full_core_taken));
    if (full_busy[full_slice] != 0)
      tb_error($sformatf("%s: %0d entries of slice %0d still busy after the drain", what,
                         full_busy[full_slice], full_slice));
  endfunction

  // Tests

  task automatic t_slice_full();
    longint io_lines[$];
    int slice;
    full_setup();
    start_test();
    slice = $urandom_range(7);
    full_lines(slice, $urandom_range(MAINT_SETS - FULL_SETS), io_lines);
    $display("slice %0d, memory latency 200 to 400 cycles", slice);

    full_count_begin(slice);
    full_traffic_on(io_lines);
    wait_cycles(traffic_cycles);
    full_traffic_off();
    full_count_end("slice_full");

    print_stats();
    u_io.print_stats();
    final_sweep();
  endtask

  // One maintenance operation under the traffic, started once the slice is full
  task automatic full_maint_phase(string name, maint_op_t op, longint io_lines[$],
                                  longint held[$]);
    longint others[$];
    int states[$];
    int per_line[longint];
    longint per_slice[`HYL_NUM_SLICES];
    longint total;
    longint elapsed;
    longint bound;
    int first;

    foreach (held[k]) if (slice_of(held[k]) != full_slice) others.push_back(held[k]);
    l2_snapshot(others, states);
    full_count_begin(full_slice);
    full_traffic_on(io_lines);
    full_wait_limit(name);
    full_busy_cycles = 0;
    first = commit_log.size();
    maint_run_bounded(op, elapsed, bound);
    $display("MEASURE %s_cycles=%0d bound=%0d form=%s entries_busy_cycles=%0d", name, elapsed,
             bound, maint_by_address(op) ? "address" : "sets", full_busy_cycles);
    if (full_busy_cycles == 0)
      tb_error($sformatf("%s: slice %0d never had every entry busy during the walk", name,
                         full_slice));
    wait_cycles(traffic_cycles / 4);
    full_traffic_off();
    full_count_end(name);

    maint_commits(first, per_line, per_slice);
    total = 0;
    foreach (per_slice[s]) total += per_slice[s];
    $display("%s: %0d maintenance commits, %0d in slice %0d", name, total, per_slice[full_slice],
             full_slice);
    if (maint_by_address(op) && total != op.last_line - op.first_line + 1)
      tb_error($sformatf("%s: %0d maintenance commits for a walk by address of %0d lines", name,
                         total, op.last_line - op.first_line + 1));
    if (per_slice[full_slice] == 0)
      tb_error($sformatf("%s: no maintenance transaction in slice %0d", name, full_slice));

    // Lines of the full slice can be back-invalidated by the traffic, so only
    // the held lines of the other slices must keep their L2 state after a clean
    check_memory(held, name);
    if (op.flush) check_flushed(held, name);
    else check_l2_unchanged(others, states, name);
  endtask

  task automatic t_slice_full_maint();
    longint held[$];
    longint extra[$];
    longint walked[$];
    longint io_lines[$];
    longint range_first;
    longint range_last;
    int first_set;
    bit set_way_flush;
    full_setup();
    start_test();
    maint_lines(24, held);
    maint_hold(held, extra);
    first_set = int'(held[0][`HYL_SET_W-1:0]);
    full_slice = $urandom_range(7);

    // The traffic uses the first sets of the held lines, and the walk by sets visits half of them
    full_lines(full_slice, first_set, io_lines);
    $display("slice %0d, traffic in sets %0d to %0d, memory latency 200 to 400 cycles",
             full_slice, first_set, first_set + FULL_SETS - 1);
    for (int k = 0; k < FULL_WALK_SETS; k++) walked.push_back(held[k]);

    // A clean and a flush, in either order of the two forms
    set_way_flush = tb_seed % 2;
    full_maint_phase("full_set_way",
                     maint_set_way(set_way_flush, first_set, first_set + FULL_WALK_SETS - 1),
                     io_lines, walked);

    // 1,024 lines around the held ones, so the slice walks about 128 of its own
    range_first = held[0] - 500;
    range_last  = range_first + 1023;
    if (set_way_flush) begin
      maint_hold(held, extra);
      for (int c = 0; c < CORES; c++) l2_cfg[c].cos = -1;
    end
    full_maint_phase("full_range", maint_range(!set_way_flush, range_first, range_last), io_lines,
                     held);

    print_stats();
    u_io.print_stats();
    final_sweep();
  endtask
