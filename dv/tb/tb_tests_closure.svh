// Back-invalidation into the fill way, and maintenance walks under traffic, included inside tb_top

  // How the victim's SnpInv answer meets the requester's own memory read
  typedef enum int {
    MEET_FREE,
    MEET_READ_FIRST,
    MEET_SNOOP_FIRST,
    MEET_SNOOP_LATE
  } meet_e;

  // Which LLC way R may fill: only V's, V's and a second one that an older
  // miss holds, or (non-inclusive build) only a way other than V's
  typedef enum int {
    FILL_ONE_WAY,
    FILL_LOCKED_WAY,
    FILL_ELSEWHERE
  } fill_e;

  task automatic wait_core_idle(int core, string what, longint limit = 20000);
    longint start;
    start = cycle;
    while (l2_ops[core].size() > 0 || !l2_idle[core]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s: core %0d still busy after %0d cycles", what, core, limit));
        return;
      end
    end
  endtask

  function automatic bit line_in(longint line, longint order[$], int first);
    for (int i = first; i < order.size(); i++) if (order[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // One round of the fill-way case. Core 0 holds V in M, and core 1's miss R
  // may fill only the ways that the fill mode gives. In the non-inclusive
  // build the lines of core 2 fill the rest of V's filter set, so V is also
  // R's filter victim. For FILL_LOCKED_WAY core 3's miss W holds the second
  // way, its CompAck held until R is granted.
  task automatic fill_way_round(int slice, int set, int way, fill_e fill, bit read_error,
                                meet_e meet, int offset);
    longint lines[$];
    longint victim;
    longint request;
    longint held;
    int other_way;
    int fillers;
    int first_read[2];
    int first_write[2];
    longint snoops_on_m;
    longint snoops;
    longint err_grants;
    longint grants;
    bit read_seen;
    bit write_seen;
    bit [31:0] request_mask;
    string what;

    what = $sformatf("slice %0d set %0d way %0d %s%s, meet %s offset %0d", slice, set, way,
                     fill.name(), read_error ? ", R's read fails" : "", meet.name(), offset);
    other_way = (way + 1 + $urandom_range(WAYS - 2)) % WAYS;
    set_lines(slice, set, 14, lines);
    victim  = lines[0];
    request = lines[1];
    held    = lines[13];

    // V by class 3, W by class 2, the fillers by class 1, R by class 0
    case (fill)
      FILL_ONE_WAY:    request_mask = 32'(1 << way);
      FILL_LOCKED_WAY: request_mask = 32'((1 << way) | (1 << other_way));
      default:         request_mask = 32'(1 << other_way);
    endcase
    apb_write(REG_COS_MASK + 12, 32'(1 << way));
    apb_write(REG_COS_MASK + 8, 32'(1 << other_way));
    apb_write(REG_COS_MASK + 4, 32'hFFFF & ~32'((1 << way) | (1 << other_way)));
    apb_write(REG_COS_MASK, request_mask);
    l2_cfg[0].cos = 3;
    l2_cfg[1].cos = 0;
    l2_cfg[2].cos = 1;
    l2_cfg[3].cos = 2;

    push(0, make_op(OP_STORE, victim));
    wait_idle();
    if (fill == FILL_LOCKED_WAY) begin
      l2_cfg[3].hold_compacks = 1'b1;
      push(3, make_op(OP_LOAD, held));
      wait_grants(3, l2_stat[3].grants + 1, {what, ": W's read"});
    end
    fillers = (fill == FILL_LOCKED_WAY) ? 10 : 11;
    for (int k = 0; k < fillers; k++) push(2, make_op(OP_LOAD, lines[2+k]));
    wait_core_idle(2, {what, ": the fillers"});

    // R, with the SnpInv answer and the memory read lined up as asked
    snoops_on_m    = l2_stat[0].snoops_on_m;
    snoops         = l2_stat[0].snoops;
    err_grants     = l2_stat[1].err_grants;
    grants         = l2_stat[1].grants;
    first_write[0] = g_mem[0].u_mem.write_order.size();
    first_write[1] = g_mem[1].u_mem.write_order.size();
    if (read_error) fail_next_read(request);
    if (meet != MEET_FREE) l2_cfg[0].hold_snoops = 1'b1;
    if (meet == MEET_SNOOP_FIRST) hold_memory_reads(1'b1);
    push(1, make_op(OP_LOAD, request));
    case (meet)
      MEET_READ_FIRST: begin
        // The read must not wait for V's holder, and the grant must wait for it
        for (int waited = 0; waited < 400 && read_position(request) < 0; waited++)
          @(posedge clk);
        if (read_position(request) < 0)
          tb_error($sformatf("%s: R's memory read waited for the back-invalidation of V", what));
        wait_cycles(offset);
        if (l2_stat[1].grants != grants)
          tb_error($sformatf("%s: R was granted before V's holder answered its SnpInv", what));
        l2_cfg[0].hold_snoops = 1'b0;
      end
      MEET_SNOOP_FIRST: begin
        wait_cycles(offset);
        l2_cfg[0].hold_snoops = 1'b0;
        for (int waited = 0; waited < 400 && l2_stat[0].snoops == snoops; waited++)
          @(posedge clk);
        wait_cycles(20);
        if (l2_stat[1].grants != grants)
          tb_error($sformatf("%s: R was granted before its memory data arrived", what));
        hold_memory_reads(1'b0);
      end
      MEET_SNOOP_LATE: begin
        wait_cycles(offset);
        l2_cfg[0].hold_snoops = 1'b0;
      end
      default: ;
    endcase
    wait_grants(1, grants + 1, {what, ": R's grant"});
    l2_cfg[3].hold_compacks = 1'b0;
    wait_idle();

    if (l2_stat[0].snoops_on_m == snoops_on_m)
      tb_error($sformatf("%s: V's holder got no snoop while it held V in M", what));
    if (l2_stat[0].snoops_on_m > snoops_on_m + 1)
      tb_error($sformatf("%s: V's holder was snooped %0d times in M", what,
                         l2_stat[0].snoops_on_m - snoops_on_m));
    if (l2_state(0, victim) != ST_I)
      tb_error($sformatf("%s: core 0 still holds V in state %0d", what, l2_state(0, victim)));
    if (read_error && l2_stat[1].err_grants != err_grants + 1)
      tb_error($sformatf("%s: R's failed read did not reach core 1 with err", what));
    if (!read_error && l2_stat[1].err_grants != err_grants)
      tb_error($sformatf("%s: R got err without a read error", what));

    // Where the fill replaced V's way, V's dirty data is in memory and V has
    // left the LLC. Otherwise it went into V's own way and not to memory.
    write_seen = line_in(victim, g_mem[0].u_mem.write_order, first_write[0]) ||
        line_in(victim, g_mem[1].u_mem.write_order, first_write[1]);
    if (fill == FILL_ELSEWHERE) begin
      if (write_seen)
        tb_error($sformatf("%s: V's dirty data went to memory although its LLC way was free",
                           what));
    end else begin
      longint single[$];
      single.push_back(victim);
      if (!write_seen) tb_error($sformatf("%s: no memory write of V", what));
      check_memory(single, what);
    end
    first_read[0] = g_mem[0].u_mem.read_order.size();
    first_read[1] = g_mem[1].u_mem.read_order.size();
    push(4, make_op(OP_LOAD, victim, AFTER_DROP));
    wait_idle();
    read_seen = line_in(victim, g_mem[0].u_mem.read_order, first_read[0]) ||
        line_in(victim, g_mem[1].u_mem.read_order, first_read[1]);
    if (fill != FILL_ELSEWHERE && !read_seen)
      tb_error($sformatf("%s: V still hit in the LLC after R's fill", what));
    if (fill == FILL_ELSEWHERE && read_seen)
      tb_error($sformatf("%s: V missed in the LLC after its dirty data was written there", what));
  endtask

  task automatic t_backinv_fill_way();
    int slice;
    int set;
    int rounds;
    // A fixed memory latency, so the snoop offsets fall before and after R's read data
    set_memory(60, 60, 60, 100, 0, 0);
    start_test();
    l2_cfg[4].cos = 1;
    slice  = $urandom_range(7);
    set    = $urandom_range((1 << `HYL_SET_W) - 64);
    rounds = 0;
    for (int fill = 0; fill < (INCLUSIVE ? 2 : 3); fill++) begin
      for (int read_error = 0; read_error < 2; read_error++) begin
        fill_way_round(slice, set + rounds, $urandom_range(WAYS - 1), fill_e'(fill), read_error,
                       MEET_FREE, 0);
        rounds++;
        fill_way_round(slice, set + rounds, $urandom_range(WAYS - 1), fill_e'(fill), read_error,
                       MEET_READ_FIRST, 100);
        rounds++;
        fill_way_round(slice, set + rounds, $urandom_range(WAYS - 1), fill_e'(fill), read_error,
                       MEET_SNOOP_FIRST, 0);
        rounds++;
        for (int offset = 10; offset <= 130; offset += 40) begin
          fill_way_round(slice, set + rounds, $urandom_range(WAYS - 1), fill_e'(fill),
                         read_error, MEET_SNOOP_LATE, offset);
          rounds++;
        end
      end
    end
    for (int c = 0; c < 4; c++) apb_write(REG_COS_MASK + 12'(4 * c), 32'hFFFF);
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    print_stats();
    final_sweep();
  endtask

  // Maintenance under traffic

  // The specification's walk bound under core and I/O traffic for T
  // transactions in the busiest slice. The testbench cannot see visits that
  // find their way locked, so K is taken as zero, which only tightens it.
  function automatic longint maint_traffic_bound(maint_op_t op, longint transactions);
    longint memory_time;
    longint core_time;
    longint settle;
    longint retire;
    longint wait_pass;
    memory_time = (g_mem[0].u_mem.fixed_latency > 0) ? g_mem[0].u_mem.fixed_latency :
        g_mem[0].u_mem.latency_max;
    memory_time += 64;
    core_time = 32;
    for (int c = 0; c < CORES; c++) begin
      if (2 * l2_cfg[c].delay_max + 32 > core_time) core_time = 2 * l2_cfg[c].delay_max + 32;
    end
    settle    = 2 * memory_time + 2 * core_time + 64;
    retire    = 40 * settle;
    wait_pass = settle + 20;
    if (maint_by_address(op))
      return maint_visits(op) + maint_address_lines(op) * 2 * retire + retire + memory_time + 64;
    return maint_visits(op) * wait_pass + transactions * (2 * retire + 7 * wait_pass) + retire +
        memory_time + 64;
  endfunction

  // Maintenance commits since a point of the commit log, per line and per slice
  function automatic void maint_commits(int first, ref int per_line[longint],
                                        ref longint per_slice[`HYL_NUM_SLICES]);
    per_line.delete();
    per_slice = '{default: 0};
    for (int i = first; i < commit_log.size(); i++) begin
      if (commit_log[i].agent != `HYL_MAINT_AGENT) continue;
      per_slice[commit_log[i].slice]++;
      if (per_line.exists(commit_log[i].line)) per_line[commit_log[i].line]++;
      else per_line[commit_log[i].line] = 1;
    end
  endfunction

  // Start, then poll until DONE with the bound under traffic as the watchdog.
  // In a walk by sets the bound grows with the transactions seen so far.
  task automatic maint_run_bounded(maint_op_t op, output longint elapsed, output longint bound);
    bit [31:0] status;
    longint per_slice[`HYL_NUM_SLICES];
    longint most;
    int scanned;
    maint_start(op);
    per_slice = '{default: 0};
    scanned   = commit_log.size();
    most      = 0;
    forever begin
      apb_read(REG_MAINT_STATUS, status);
      for (; scanned < commit_log.size(); scanned++) begin
        if (commit_log[scanned].agent != `HYL_MAINT_AGENT) continue;
        per_slice[commit_log[scanned].slice]++;
        if (per_slice[commit_log[scanned].slice] > most) most = per_slice[commit_log[scanned].slice];
      end
      bound = maint_traffic_bound(op, most);
      if (status & MAINT_DONE) break;
      if (cycle - maint_start_cycle > bound) begin
        tb_error($sformatf("%s not done %0d cycles after its start, bound under traffic %0d",
                           maint_name(op), cycle - maint_start_cycle, bound));
        ->dump_open;
        break;
      end
      wait_cycles(32);
    end
    elapsed = cycle - maint_start_cycle;
    maint_wait(op, bound, status);
    if (status & MAINT_WR_ERR) tb_error($sformatf("%s: WR_ERR without a write error", maint_name(op)));
  endtask

  // Traffic of every core and the I/O port over the given lines
  function automatic void maint_background(longint hot[$], bit with_io);
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].cos = -1;
      l2_hot[c] = hot;
      l2_cfg[c].random_on = 1'b1;
    end
    u_io.hot           = hot;
    u_io.write_pct     = 50;
    u_io.full_line_pct = 50;
    u_io.id_count      = 4;
    u_io.random_on     = with_io;
  endfunction

  task automatic maint_quiet_down(bit with_io);
    random_traffic(1'b0);
    u_io.random_on = 1'b0;
    wait_idle();
    if (with_io) wait_io_idle();
  endtask

  // One range operation under traffic. The held lines are set up first and
  // left alone by the traffic unless the I/O port strays onto them, and the
  // untouched lines of the range are never accessed.
  task automatic range_phase(string name, bit flush, longint first_line, longint last_line,
                             longint held[$], longint traffic[$], longint untouched[$]);
    longint extra[$];
    longint quiet[$];
    int states[$];
    int per_line[longint];
    longint per_slice[`HYL_NUM_SLICES];
    longint total;
    longint elapsed;
    longint bound;
    maint_op_t op;
    int first;

    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    foreach (held[k]) remember(held[k]);
    foreach (traffic[k]) remember(traffic[k]);
    maint_hold(held, extra);
    quiet = held;
    l2_snapshot(quiet, states);
    u_io.touched.delete();
    maint_background(traffic, 1'b1);
    wait_cycles(100 + $urandom_range(200));
    op    = maint_range(flush, first_line, last_line);
    first = commit_log.size();
    maint_run_bounded(op, elapsed, bound);
    $display("MEASURE %s_cycles=%0d bound=%0d form=%s", name, elapsed, bound,
             maint_by_address(op) ? "address" : "sets");
    maint_quiet_down(1'b1);

    maint_commits(first, per_line, per_slice);
    total = 0;
    foreach (per_slice[s]) total += per_slice[s];
    if (maint_by_address(op) && total != last_line - first_line + 1)
      tb_error($sformatf("%s: %0d maintenance commits for a walk by address of %0d lines", name,
                         total, last_line - first_line + 1));
    foreach (untouched[k]) begin
      if (u_io.touched.exists(untouched[k])) continue;
      if (!maint_by_address(op) && per_line.exists(untouched[k]))
        tb_error($sformatf("%s: a walk by sets committed line %0h, which no cache held", name,
                           untouched[k]));
    end

    // I/O bursts run on past their first line, so a held line they touched is left to the model
    for (int k = quiet.size() - 1; k >= 0; k--) begin
      if (u_io.touched.exists(quiet[k])) begin
        quiet.delete(k);
        for (int c = CORES - 1; c >= 0; c--) states.delete(k * CORES + c);
      end
    end
    check_memory(quiet, name);
    if (flush) check_flushed(quiet, name);
    else check_l2_unchanged(quiet, states, name);
  endtask

  // Lines first_line + offset for each offset from first to last
  function automatic void line_span(longint first_line, int first, int last, ref longint lines[$]);
    lines.delete();
    for (int k = first; k <= last; k++) lines.push_back(first_line + k);
  endfunction

  // A 4 KiB page of a fresh region
  function automatic longint fresh_page();
    region++;
    return (longint'(region) << 24) | (longint'($urandom_range(255)) << 14) |
        (longint'($urandom_range(15)) << 6);
  endfunction

  // Traffic lines outside every range of the test, spread over the slices
  function automatic void outside_lines(ref longint lines[$]);
    longint spread[$];
    private_lines(0, 16, spread);
    foreach (spread[k]) lines.push_back(spread[k]);
  endfunction

  // A one-line range under traffic, checked as range_phase checks it but timed
  // from the start write to the rise of irq with only MAINT_DONE enabled. The
  // memory latency is fixed for the phase because a random write latency and a
  // 35-cycle poll of MAINT_STATUS would otherwise make up most of the figure.
  task automatic one_line_phase(string name, bit flush, longint line, longint held[$],
                                longint traffic[$]);
    longint extra[$];
    longint quiet[$];
    int states[$];
    int per_line[longint];
    longint per_slice[`HYL_NUM_SLICES];
    longint total;
    longint elapsed;
    longint bound;
    bit [31:0] status;
    maint_op_t op;
    int first;
    int fixed_latency;
    int latency_min;
    int latency_max;
    int ready_pct;
    int read_error_pct;
    int write_error_pct;

    fixed_latency   = g_mem[0].u_mem.fixed_latency;
    latency_min     = g_mem[0].u_mem.latency_min;
    latency_max     = g_mem[0].u_mem.latency_max;
    ready_pct       = g_mem[0].u_mem.ready_pct;
    read_error_pct  = g_mem[0].u_mem.read_error_pct;
    write_error_pct = g_mem[0].u_mem.write_error_pct;
    set_memory(40, 10, 80, 100, 0, 0);

    // Held lines and background traffic
    for (int c = 0; c < CORES; c++) l2_cfg[c].cos = 0;
    foreach (held[k]) remember(held[k]);
    foreach (traffic[k]) remember(traffic[k]);
    maint_hold(held, extra);
    quiet = held;
    l2_snapshot(quiet, states);
    u_io.touched.delete();
    maint_background(traffic, 1'b1);
    apb_write(REG_IRQ_ENABLE, IRQ_MAINT_DONE);
    wait_cycles(100 + $urandom_range(200));

    // Start, then watch irq every cycle
    op    = maint_range(flush, line, line);
    first = commit_log.size();
    bound = maint_traffic_bound(op, 0);
    if (irq) tb_error($sformatf("%s: irq high before the start", name));
    maint_start(op);
    while (!irq && cycle - maint_start_cycle <= bound) @(posedge clk);
    elapsed = cycle - maint_start_cycle;
    if (!irq) begin
      tb_error($sformatf("%s: no MAINT_DONE interrupt within the bound under traffic, %0d cycles",
                         name, bound));
      ->dump_open;
    end
    maint_wait(op, bound, status);
    if (status & MAINT_WR_ERR) tb_error($sformatf("%s: WR_ERR without a write error", name));
    apb_write(REG_IRQ_ENABLE, 0);
    $display("MEASURE %s_cycles=%0d bound=%0d form=%s", name, elapsed, bound,
             maint_by_address(op) ? "address" : "sets");
    maint_quiet_down(1'b1);
    set_memory(fixed_latency, latency_min, latency_max, ready_pct, read_error_pct,
               write_error_pct);

    // One commit, and the held lines as the operation leaves them
    maint_commits(first, per_line, per_slice);
    total = 0;
    foreach (per_slice[s]) total += per_slice[s];
    if (maint_by_address(op) && total != 1)
      tb_error($sformatf("%s: %0d maintenance commits for a walk by address of one line", name,
                         total));
    for (int k = quiet.size() - 1; k >= 0; k--) begin
      if (u_io.touched.exists(quiet[k])) begin
        quiet.delete(k);
        for (int c = CORES - 1; c >= 0; c--) states.delete(k * CORES + c);
      end
    end
    check_memory(quiet, name);
    if (flush) check_flushed(quiet, name);
    else check_l2_unchanged(quiet, states, name);
  endtask

  task automatic t_maint_range_addr();
    longint page;
    longint held[$];
    longint traffic[$];
    longint untouched[$];
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();

    // One line held, flushed and then cleaned, with lines of its page under traffic.
    // I/O bursts run forward from their line and wrap within aligned blocks or
    // the page, so they never reach the lines below the traffic.
    page = fresh_page();
    for (int round = 0; round < 2; round++) begin
      line_span(page, 8, 8, held);
      line_span(page, 16, 23, traffic);
      outside_lines(traffic);
      one_line_phase(round ? "one_line_clean" : "one_line_flush", !round, page + 8, held,
                     traffic);
    end

    // A 4 KiB page: held lines, lines under traffic and lines nobody touches
    for (int round = 0; round < 2; round++) begin
      page = fresh_page();
      line_span(page, 40, 63, held);
      line_span(page, 0, 15, traffic);
      outside_lines(traffic);
      line_span(page, 24, 39, untouched);
      range_phase(round ? "page_clean" : "page_flush", !round, page, page + 63, held, traffic,
                  untouched);
    end

    // The last page of the 48-bit space, ending at its top line
    page = LAST_LINE - 63;
    line_span(page, 40, 63, held);
    line_span(page, 0, 15, traffic);
    outside_lines(traffic);
    line_span(page, 16, 39, untouched);
    range_phase("top_flush", 1'b1, page, LAST_LINE, held, traffic, untouched);
    print_stats();
    final_sweep();
  endtask

  // Ranges one line below and exactly at the threshold between the two forms
  task automatic t_maint_range_threshold();
    localparam longint THRESHOLD = longint'(1) << (`HYL_SET_W + 4);
    longint first_line;
    longint held[$];
    longint ends[$];
    longint traffic[$];
    longint untouched[$];
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    for (int round = 0; round < 2; round++) begin
      longint last_line;
      first_line = fresh_page();
      last_line  = first_line + THRESHOLD - 2 + round;
      line_span(first_line, 0, 11, held);
      line_span(last_line - 11, 0, 11, ends);
      foreach (ends[k]) held.push_back(ends[k]);
      line_span(first_line, 8000, 8015, traffic);
      outside_lines(traffic);
      line_span(first_line, 5000, 5015, untouched);
      range_phase(round ? "at_threshold_clean" : "below_threshold_flush", !round, first_line,
                  last_line, held, traffic, untouched);
    end
    print_stats();
    final_sweep();
  endtask

  // Refused ranges change nothing, under traffic and while a walk runs
  task automatic t_maint_range_refuse();
    longint page;
    longint traffic[$];
    longint refused[$];
    int per_line[longint];
    longint per_slice[`HYL_NUM_SLICES];
    longint total;
    longint elapsed;
    longint bound;
    maint_op_t op;
    bit [31:0] irq_status;
    int first;
    for (int c = 0; c < CORES; c++) l2_backpressure(c);
    start_test();
    page = fresh_page();
    line_span(page, 0, 15, traffic);
    outside_lines(traffic);
    foreach (traffic[k]) remember(traffic[k]);
    maint_background(traffic, 1'b1);
    wait_cycles(200);

    // Pairs of first and last line: empty (the last one below the first),
    // reversed by a page, reversed only in the HI words, and the top line before line 0
    refused = '{page + 1, page, page + 64, page, longint'(1) << 32, (longint'(1) << 32) - 1,
                LAST_LINE, 0};
    apb_write(REG_MAINT_CTRL, MAINT_OP_FLUSH | MAINT_MODE_RANGE);
    first = commit_log.size();
    for (int k = 0; k < refused.size(); k += 2) begin
      for (int flush = 0; flush < 2; flush++) begin
        op = maint_range(flush, refused[k], refused[k+1]);
        maint_start(op, 1'b1);
        apb_expect(REG_MAINT_STATUS, 0, "MAINT_STATUS after a refused range");
        apb_expect(REG_MAINT_CTRL, MAINT_OP_FLUSH | MAINT_MODE_RANGE,
                   "MAINT_CTRL after a refused range");
        apb_expect(REG_MAINT_START_LO, refused[k][31:0], "MAINT_START_LO of a refused range");
        apb_expect(REG_MAINT_START_HI, 32'(refused[k][41:32]), "MAINT_START_HI of a refused range");
        apb_expect(REG_MAINT_END_LO, refused[k+1][31:0], "MAINT_END_LO of a refused range");
        apb_expect(REG_MAINT_END_HI, 32'(refused[k+1][41:32]), "MAINT_END_HI of a refused range");
      end
    end
    wait_cycles(300);
    apb_expect(REG_MAINT_STATUS, 0, "MAINT_STATUS after the refused ranges");
    apb_read(REG_IRQ_STATUS, irq_status);
    if (irq_status & IRQ_MAINT_DONE) tb_error("MAINT_DONE raised by a refused range");
    maint_commits(first, per_line, per_slice);
    foreach (per_slice[s])
      if (per_slice[s] != 0)
        tb_error($sformatf("slice %0d committed %0d maintenance transactions after refused starts", s,
                           per_slice[s]));

    // Accepted edges: two lines across the 32-bit boundary of the line address, and one line
    for (int round = 0; round < 2; round++) begin
      op = round ? maint_range(1'b0, page + 5, page + 5) :
          maint_range(1'b1, (longint'(1) << 32) - 1, longint'(1) << 32);
      first = commit_log.size();
      maint_run_bounded(op, elapsed, bound);
      maint_commits(first, per_line, per_slice);
      total = 0;
      foreach (per_slice[s]) total += per_slice[s];
      if (total != op.last_line - op.first_line + 1)
        tb_error($sformatf("%s of %0d lines: %0d maintenance commits", maint_name(op),
                           op.last_line - op.first_line + 1, total));
    end

    // While a walk runs, range registers and starts are refused and keep their values
    op = maint_range(1'b0, page, page + 4095);
    maint_start(op);
    apb_write(REG_MAINT_START_LO, 32'h5, 1'b1);
    apb_write(REG_MAINT_START_HI, 32'h1, 1'b1);
    apb_write(REG_MAINT_END_LO, 32'h0, 1'b1);
    apb_write(REG_MAINT_END_HI, 32'h0, 1'b1);
    apb_write(REG_MAINT_CTRL, MAINT_START | MAINT_MODE_RANGE, 1'b1);
    apb_expect(REG_MAINT_STATUS, MAINT_BUSY, "MAINT_STATUS while the walk runs", MAINT_BUSY);
    apb_expect(REG_MAINT_START_LO, page[31:0], "MAINT_START_LO after a refused write");
    apb_expect(REG_MAINT_START_HI, 32'(page[41:32]), "MAINT_START_HI after a refused write");
    apb_expect(REG_MAINT_END_LO, 32'(page + 4095), "MAINT_END_LO after a refused write");
    apb_expect(REG_MAINT_END_HI, 32'((page + 4095) >> 32), "MAINT_END_HI after a refused write");
    begin
      bit [31:0] status;
      maint_wait(op, maint_traffic_bound(op, 0), status);
    end
    maint_quiet_down(1'b1);
    print_stats();
    final_sweep();
  endtask

  // Requests open in all L2s, summed every cycle while counting
  bit     count_open = 1'b0;
  longint open_requests;

  for (genvar c = 0; c < CORES; c++) begin : g_open_count
    always @(posedge clk) if (count_open) open_requests += g_core[c].u_l2.outstanding;
  end

  // A whole-cache flush while every core and the I/O port issue as fast as they can
  task automatic t_maint_flush_saturated();
    longint held[$];
    longint extra[$];
    longint hot[$];
    longint shared[$];
    longint io_lines[$];
    longint requests_before;
    longint elapsed;
    longint bound;
    maint_op_t op;
    // Deep L2 buffers, no backpressure, and loads that drop their line, so
    // nearly every operation is a request to the block
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].issue_pct       = 100;
      l2_cfg[c].load_after      = AFTER_DROP;
      l2_cfg[c].load_weight     = 60;
      l2_cfg[c].store_weight    = 30;
      l2_cfg[c].evict_weight    = 10;
      l2_cfg[c].ddat_depth      = 48;
      l2_cfg[c].drsp_depth      = 8;
      l2_cfg[c].max_outstanding = 24;
    end
    start_test();
    maint_lines(24, held);
    maint_hold(held, extra);

    set_lines($urandom_range(7), $urandom_range(MAINT_SETS - 1), 8, shared);
    for (int c = 0; c < CORES; c++) begin
      private_lines(c, 256, hot);
      foreach (shared[k]) hot.push_back(shared[k]);
      l2_hot[c] = hot;
      l2_cfg[c].cos = -1;
    end
    private_lines(0, 32, io_lines);
    u_io.hot           = io_lines;
    u_io.issue_pct     = 100;
    u_io.write_pct     = 50;
    u_io.full_line_pct = 50;
    u_io.id_count      = 8;
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    wait_cycles(1000);

    op = maint_set_way(1'b1, 0, MAINT_SETS - 1);
    requests_before = sum_stat("requests");
    open_requests = 0;
    count_open    = 1'b1;
    maint_run_bounded(op, elapsed, bound);
    count_open = 1'b0;
    $display("MEASURE maint_flush_saturated_cycles=%0d bound=%0d", elapsed, bound);
    $display("MEASURE maint_flush_saturated_core_requests_per_cycle=%0.2f",
             real'(sum_stat("requests") - requests_before) / real'(elapsed));
    $display("MEASURE maint_flush_saturated_core_requests_open=%0.1f",
             real'(open_requests) / real'(elapsed));
    maint_quiet_down(1'b1);
    check_memory(held, maint_name(op));
    check_flushed(held, maint_name(op));
    print_stats();
    u_io.print_stats();
    final_sweep();
  endtask

  // The hit bandwidth while a whole-cache clean walks every set and way
  task automatic hit_walk_begin();
    maint_start(maint_set_way(1'b0, 0, MAINT_SETS - 1));
  endtask

  task automatic hit_walk_check();
    apb_expect(REG_MAINT_STATUS, MAINT_BUSY, "walk during the whole bandwidth window", MAINT_BUSY);
  endtask

  task automatic t_maint_uniform_hits();
    real percent;
    bit [31:0] status;
    maint_op_t op;
    hit_bandwidth(AFTER_DROP, percent, 1'b1);
    $display("MEASURE maint_uniform_hit_bw_pct=%0.1f", percent);
    if (percent < UNIFORM_HIT_TARGET)
      tb_error($sformatf("uniform hit bandwidth %0.1f%% while a walk runs, target %0.1f%%",
                         percent, UNIFORM_HIT_TARGET));
    op = maint_set_way(1'b0, 0, MAINT_SETS - 1);
    maint_wait(op, maint_traffic_bound(op, maint_visits(op)), status);
    final_sweep();
  endtask
