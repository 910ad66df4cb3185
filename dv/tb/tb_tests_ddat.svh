// Read-data match and sender tests, included inside tb_top

  localparam int DDAT_DEEP = 62;
  localparam int DDAT_LINES_PER_SLICE = 1 << 10;
  localparam real DDAT_FANOUT_TARGET = 0.45;
  // Cycles a line must stay undelivered while its core holds every credit back
  localparam int DDAT_HOLD_CYCLES = 100;
  // A hit requested this long ago is complete in its slice, whatever the queueing
  localparam int DDAT_READY_CYCLES = 40;
  // The match takes a line of a slice that keeps asking within 2 x NA cycles.
  // The slice asks again once the two beats of its last line are out, so
  // two of its lines may reach the port 2 x NA + 2 cycles apart.
  localparam int DDAT_MATCH_GAP = 2 * `HYL_NUM_AGENTS + 2;

  // Port counts, kept while ddat_counting is set

  bit     ddat_counting = 1'b0;
  int     ddat_watch_slice = -1;
  longint ddat_sent_at       [CORES][64];
  bit     ddat_waiting       [CORES][64];
  bit     ddat_in_line       [CORES];
  longint ddat_beat0_at      [CORES];
  longint ddat_port_beats    [CORES];
  longint ddat_slice_lines   [`HYL_NUM_SLICES];
  longint ddat_dest_lines    [CORES];
  longint ddat_dest_changes;
  int     ddat_last_dest;
  longint ddat_pair_gap_max;
  longint ddat_latencies     [$];
  longint ddat_latency_sum;
  longint ddat_latency_max;

  // Only the watched core is served: a slice that holds a complete line for
  // it must get a line to it within DDAT_MATCH_GAP cycles
  int     ddat_match_core = -1;
  int     ddat_req_home      [CORES][64];
  longint ddat_taken_at      [CORES][`HYL_NUM_SLICES];
  longint ddat_match_gap_max;
  int     ddat_match_errors;

  function automatic void ddat_counts_clear();
    ddat_port_beats   = '{default: 0};
    ddat_slice_lines  = '{default: 0};
    ddat_dest_lines   = '{default: 0};
    ddat_dest_changes = 0;
    ddat_last_dest    = -1;
    ddat_pair_gap_max = 0;
    ddat_latencies.delete();
    ddat_latency_sum  = 0;
    ddat_latency_max  = 0;
    ddat_match_gap_max = 0;
    ddat_match_errors = 0;
  endfunction

  task automatic ddat_match_check(int core);
    longint ready;
    longint waited;
    for (int t = 0; t < 64; t++) begin
      if (ddat_waiting[core][t] && cycle - ddat_sent_at[core][t] >= DDAT_READY_CYCLES) begin
        ready = ddat_sent_at[core][t] + DDAT_READY_CYCLES;
        if (ddat_taken_at[core][ddat_req_home[core][t]] > ready)
          ready = ddat_taken_at[core][ddat_req_home[core][t]];
        waited = cycle - ready;
        if (waited > ddat_match_gap_max) ddat_match_gap_max = waited;
        if (waited == DDAT_MATCH_GAP + 1 && ddat_match_errors < 10) begin
          ddat_match_errors++;
          tb_error($sformatf("core %0d txid %0d: slice %0d holds a hit requested in cycle %0d and has sent the core nothing for %0d cycles, bound %0d",
                             core, t, ddat_req_home[core][t], ddat_sent_at[core][t], waited,
                             DDAT_MATCH_GAP));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      foreach (ddat_waiting[c, t]) ddat_waiting[c][t] = 1'b0;
      foreach (ddat_in_line[c]) ddat_in_line[c] = 1'b0;
    end else begin
      if (ddat_match_core >= 0) ddat_match_check(ddat_match_core);
      for (int c = 0; c < CORES; c++) begin
        bit [`HYL_REQ_W-1:0]  request;
        bit [`HYL_DDAT_W-1:0] beat;
        int                   txid;
        int                   home;
        longint               latency;
        request = core_req_flit[c*`HYL_REQ_W+:`HYL_REQ_W];
        beat    = core_ddat_flit[c*`HYL_DDAT_W+:`HYL_DDAT_W];
        if (core_req_valid[c] && request[`HYL_REQ_OP] <= `HYL_REQ_UPGRADE) begin
          txid = int'(request[`HYL_REQ_TXID]);
          ddat_sent_at[c][txid] = cycle;
          ddat_waiting[c][txid] = 1'b1;
          ddat_req_home[c][txid] = ddat_home(longint'(request[`HYL_REQ_LINE]));
        end
        if (core_ddat_valid[c]) begin
          txid = int'(beat[`HYL_DDAT_TXID]);
          home = int'(beat[`HYL_DDAT_SLICE]);
          if (ddat_counting) ddat_port_beats[c]++;

          // Beat 1 ends the line that the port's last beat 0 opened
          if (beat[`HYL_DDAT_BEAT]) begin
            if (!ddat_in_line[c])
              tb_error($sformatf("core %0d: beat 1 of txid %0d with no line open on the port", c,
                                 txid));
            else if (ddat_counting && cycle - ddat_beat0_at[c] > ddat_pair_gap_max)
              ddat_pair_gap_max = cycle - ddat_beat0_at[c];
            ddat_in_line[c] = 1'b0;
          end else begin
            if (ddat_in_line[c])
              tb_error($sformatf("core %0d: beat 0 of txid %0d inside another line", c, txid));
            ddat_in_line[c]  = 1'b1;
            ddat_beat0_at[c] = cycle;
            ddat_taken_at[c][home] = cycle;
            if (ddat_waiting[c][txid]) begin
              latency = cycle - ddat_sent_at[c][txid];
              ddat_waiting[c][txid] = 1'b0;
              if (ddat_counting) begin
                ddat_latencies.push_back(latency);
                ddat_latency_sum += latency;
                if (latency > ddat_latency_max) ddat_latency_max = latency;
              end
            end
            if (ddat_counting) begin
              ddat_slice_lines[home]++;
              if (home == ddat_watch_slice) begin
                ddat_dest_lines[c]++;
                if (ddat_last_dest >= 0 && ddat_last_dest != c) ddat_dest_changes++;
                ddat_last_dest = c;
              end
            end
          end
        end
      end
    end
  end

  // Addresses

  // Home slice by the XOR fold of the specification, independent of the RTL's macro
  function automatic int ddat_home(longint line);
    int home;
    home = 0;
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < 14; k++) home ^= int'(line[3*k+i]) << i;
    end
    return home;
  endfunction

  // Lines of one core in one slice, banks in turn and random sets. Bit 38
  // keeps them apart from the lines of private_lines and set_lines.
  function automatic void ddat_lines(int core, int slice, int count, ref longint lines[$]);
    longint line;
    int     set;
    region++;
    lines.delete();
    for (int i = 0; i < count; i++) begin
      set  = ($urandom_range(DDAT_LINES_PER_SLICE - 1) & ~3) | (i % 4);
      line = (longint'(1) << 38) | (longint'(core + 1) << 32) | (longint'(region) << 20) |
          (longint'(i) << 10) | longint'(set);
      line ^= longint'(ddat_home(line) ^ slice) << 39;
      if (ddat_home(line) != slice || slice_of(line) != slice)
        tb_error($sformatf("line %0h: fold gives slice %0d, testbench hash %0d, wanted %0d", line,
                           ddat_home(line), slice_of(line), slice));
      lines.push_back(line);
      remember(line);
    end
  endfunction

  // Lines of one core spread evenly over the eight slices
  function automatic void ddat_spread(int core, int per_slice, ref longint lines[$]);
    longint part[$];
    lines.delete();
    for (int s = 0; s < `HYL_NUM_SLICES; s++) begin
      ddat_lines(core, s, per_slice, part);
      foreach (part[k]) lines.push_back(part[k]);
    end
    lines.shuffle();
  endfunction

  // Core settings

  function automatic void ddat_buffers(int core, int depth);
    l2_cfg[core].ddat_depth      = depth;
    l2_cfg[core].drsp_depth      = 8;
    l2_cfg[core].max_outstanding = depth / 2;
  endfunction

  // Loads that miss once and then always hit: the line is dropped silently
  function automatic void ddat_hit_traffic(int core, int issue_pct);
    l2_cfg[core].load_weight  = 100;
    l2_cfg[core].store_weight = 0;
    l2_cfg[core].evict_weight = 0;
    l2_cfg[core].load_after   = AFTER_DROP;
    l2_cfg[core].issue_pct    = issue_pct;
  endfunction

  task automatic ddat_preload(int core, longint lines[$]);
    foreach (lines[k]) push(core, make_op(OP_LOAD, lines[k], AFTER_EVICT));
  endtask

  function automatic int ddat_credits_unreturned(int core);
    case (core)
      0: return g_core[0].u_l2.ddat_to_return;
      1: return g_core[1].u_l2.ddat_to_return;
      2: return g_core[2].u_l2.ddat_to_return;
      3: return g_core[3].u_l2.ddat_to_return;
      4: return g_core[4].u_l2.ddat_to_return;
      5: return g_core[5].u_l2.ddat_to_return;
      6: return g_core[6].u_l2.ddat_to_return;
      default: return g_core[7].u_l2.ddat_to_return;
    endcase
  endfunction

  function automatic int ddat_credits_at_home(int core);
    case (core)
      0: return g_core[0].u_l2.ddat_held_by_home;
      1: return g_core[1].u_l2.ddat_held_by_home;
      2: return g_core[2].u_l2.ddat_held_by_home;
      3: return g_core[3].u_l2.ddat_held_by_home;
      4: return g_core[4].u_l2.ddat_held_by_home;
      5: return g_core[5].u_l2.ddat_held_by_home;
      6: return g_core[6].u_l2.ddat_held_by_home;
      default: return g_core[7].u_l2.ddat_held_by_home;
    endcase
  endfunction

  // Credit count of one core, seen at the port. With every credit back at
  // the block and none returned from then on, the block must deliver exactly
  // depth / 2 lines: one fewer means a credit was lost, one more that a
  // credit was counted twice. The core stays idle otherwise, because a line
  // held for want of credits may hold up other lines of its slice.
  task automatic ddat_credit_check(int core, longint lines[$], string what);
    int     depth;
    int     due;
    int     waited;
    longint grants_before;
    depth = l2_cfg[core].ddat_depth;
    due   = depth / 2;
    if (lines.size() < due + 1) $fatal(1, "%s: %0d lines for a credit check of depth %0d", what,
                                       lines.size(), depth);
    waited = 0;
    while (ddat_credits_unreturned(core) != 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (ddat_credits_at_home(core) != depth)
      tb_error($sformatf("%s: core %0d holds %0d data credits at the block after draining, depth %0d",
                         what, core, ddat_credits_at_home(core), depth));

    l2_cfg[core].credit_pct = 0;
    grants_before = l2_stat[core].grants;
    for (int k = 0; k <= due; k++) push(core, make_op(OP_LOAD, lines[k], AFTER_DROP));
    waited = 0;
    while (l2_stat[core].grants - grants_before < due && waited < 4 * watchdog_bound()) begin
      @(posedge clk);
      waited++;
    end
    if (l2_stat[core].grants - grants_before < due)
      tb_error($sformatf("%s: core %0d got %0d of %0d lines on its %0d credits: a credit was lost",
                         what, core, l2_stat[core].grants - grants_before, due, depth));
    wait_cycles(DDAT_HOLD_CYCLES);
    if (l2_stat[core].grants - grants_before > due)
      tb_error($sformatf("%s: core %0d got %0d lines on %0d credits: a credit was counted twice",
                         what, core, l2_stat[core].grants - grants_before, depth));
    l2_cfg[core].credit_pct = 100;
    wait_idle(4 * longint'(watchdog_bound()));
    if (l2_stat[core].grants - grants_before != due + 1)
      tb_error($sformatf("%s: core %0d got %0d lines for %0d requests", what, core,
                         l2_stat[core].grants - grants_before, due + 1));
  endtask

  task automatic ddat_window(longint cycles);
    ddat_counts_clear();
    ddat_counting = 1'b1;
    wait_cycles(cycles);
    ddat_counting = 1'b0;
  endtask

  function automatic real ddat_port_pct(int core, longint cycles);
    return 100.0 * real'(ddat_port_beats[core]) / real'(cycles);
  endfunction

  // Credits held back in bursts while ddat_bursts_on is set
  bit ddat_bursts_on = 1'b0;

  task automatic ddat_credit_bursts(int core);
    ddat_bursts_on = 1'b1;
    fork
      while (ddat_bursts_on) begin
        l2_cfg[core].credit_pct = 0;
        wait_cycles($urandom_range(80, 20));
        l2_cfg[core].credit_pct = 100;
        wait_cycles($urandom_range(40, 4));
      end
    join_none
  endtask

  // Tests

  // Every slice returns hits to one core with a deep buffer, first with
  // prompt credits, then slow ones, then credits in bursts, then with the
  // other seven cores reading too
  task automatic t_ddat_hotspot();
    longint lines[$];
    longint own[CORES][$];
    longint window;
    int     hot;
    real    fast_pct;
    real    slow_pct;
    real    burst_pct;
    real    shared_pct;
    real    fast_mean;
    longint fast_max;
    longint grants_before;
    window = 1000;
    void'($value$plusargs("window=%d", window));
    hot = $urandom_range(CORES - 1);
    for (int c = 0; c < CORES; c++) ddat_buffers(c, (c == hot) ? DDAT_DEEP : 16);
    start_test();
    for (int c = 0; c < CORES; c++) begin
      ddat_spread(c, (c == hot) ? 12 : 4, lines);
      own[c] = lines;
      l2_hot[c] = lines;
      ddat_preload(c, lines);
    end
    wait_idle();
    for (int c = 0; c < CORES; c++) ddat_hit_traffic(c, (c == hot) ? 100 : 40);

    // Prompt credits
    grants_before = l2_stat[hot].grants;
    l2_cfg[hot].random_on = 1'b1;
    wait_cycles(300);
    for (int s = 0; s < `HYL_NUM_SLICES; s++) ddat_taken_at[hot][s] = cycle;
    ddat_match_core = hot;
    ddat_window(window);
    ddat_match_core = -1;
    fast_pct = ddat_port_pct(hot, window);
    fast_mean = real'(ddat_latency_sum) / real'(ddat_latencies.size() > 0 ? ddat_latencies.size() : 1);
    fast_max = ddat_latency_max;
    $display("hot core %0d: %0d lines from slices %p, pair gap at most %0d, a ready slice waited at most %0d cycles",
             hot, ddat_port_beats[hot] / 2, ddat_slice_lines, ddat_pair_gap_max,
             ddat_match_gap_max);
    foreach (ddat_slice_lines[s]) begin
      if (ddat_slice_lines[s] == 0)
        tb_error($sformatf("slice %0d returned no line to the hot core", s));
    end

    // Slow credits with long buffer delays
    l2_cfg[hot].credit_pct = 25;
    l2_cfg[hot].delay_max  = 12;
    ddat_window(window);
    slow_pct = ddat_port_pct(hot, window);

    // Credits held back and returned in bursts
    l2_cfg[hot].delay_max = 3;
    ddat_credit_bursts(hot);
    ddat_window(window);
    ddat_bursts_on = 1'b0;
    burst_pct = ddat_port_pct(hot, window);
    wait_cycles(100);

    // Every other core reads its own lines from every slice as well
    l2_cfg[hot].credit_pct = 100;
    l2_cfg[hot].delay_max  = 0;
    random_traffic(1'b1);
    wait_cycles(200);
    ddat_window(window);
    shared_pct = ddat_port_pct(hot, window);
    for (int c = 0; c < CORES; c++) begin
      if (ddat_port_beats[c] == 0) tb_error($sformatf("core %0d got no data while sharing", c));
    end
    random_traffic(1'b0);
    wait_idle(4 * longint'(watchdog_bound()));
    $display("hot core %0d completed %0d lines in the four phases", hot,
             l2_stat[hot].grants - grants_before);
    print_stats();

    // Every credit must be back at the block, no more and no fewer
    for (int c = 0; c < CORES; c++) ddat_credit_check(c, own[c], "after the hot spot");

    $display("MEASURE ddat_hotspot_fast_pct=%0.1f", fast_pct);
    $display("MEASURE ddat_hotspot_fast_latency_mean=%0.1f", fast_mean);
    $display("MEASURE ddat_hotspot_fast_latency_max=%0d", fast_max);
    $display("MEASURE ddat_hotspot_slow_credit_pct=%0.1f", slow_pct);
    $display("MEASURE ddat_hotspot_burst_credit_pct=%0.1f", burst_pct);
    $display("MEASURE ddat_hotspot_shared_pct=%0.1f", shared_pct);
  endtask

  // One slice holds hits for all eight cores, so it should send a line every
  // two cycles to changing destinations
  task automatic t_ddat_fanout();
    longint lines[$];
    longint own[CORES][$];
    longint window;
    longint total;
    int     slice;
    real    rate;
    window = 2000;
    void'($value$plusargs("window=%d", window));
    slice = $urandom_range(`HYL_NUM_SLICES - 1);
    for (int c = 0; c < CORES; c++) ddat_buffers(c, 48);
    start_test();
    for (int c = 0; c < CORES; c++) begin
      ddat_lines(c, slice, 32, lines);
      own[c] = lines;
      l2_hot[c] = lines;
      ddat_preload(c, lines);
    end
    wait_idle();
    for (int c = 0; c < CORES; c++) ddat_hit_traffic(c, 100);
    random_traffic(1'b1);
    wait_cycles(300);
    ddat_watch_slice = slice;
    ddat_window(window);
    random_traffic(1'b0);
    wait_idle(4 * longint'(watchdog_bound()));
    print_stats();

    total = 0;
    foreach (ddat_slice_lines[s]) begin
      total += ddat_slice_lines[s];
      if (s != slice && ddat_slice_lines[s] != 0)
        tb_error($sformatf("%0d lines from slice %0d, every line is in slice %0d",
                           ddat_slice_lines[s], s, slice));
    end
    rate = real'(ddat_slice_lines[slice]) / real'(window);
    $display("slice %0d: %0d lines to cores %p, destination changed %0d times, pair gap at most %0d",
             slice, ddat_slice_lines[slice], ddat_dest_lines, ddat_dest_changes,
             ddat_pair_gap_max);
    $display("MEASURE ddat_fanout_lines_per_cycle=%0.3f", rate);
    $display("MEASURE ddat_fanout_destination_change_pct=%0.1f",
             100.0 * real'(ddat_dest_changes) / real'(total > 1 ? total - 1 : 1));
    if (rate < DDAT_FANOUT_TARGET)
      tb_error($sformatf("slice %0d sent %0.3f lines per cycle, target %0.2f", slice, rate,
                         DDAT_FANOUT_TARGET));

    // No destination starves: each gets at least a quarter of an equal share
    for (int c = 0; c < CORES; c++) begin
      if (4 * CORES * ddat_dest_lines[c] < ddat_slice_lines[slice])
        tb_error($sformatf("core %0d got %0d of the slice's %0d lines", c, ddat_dest_lines[c],
                           ddat_slice_lines[slice]));
    end
    for (int c = 0; c < CORES; c++) ddat_credit_check(c, own[c], "after the fan-out");
  endtask

  // Hits and misses from every core with random credits and memory latency,
  // I/O reads beside them, and a reset in mid-traffic with a request and an
  // I/O read waiting from the first cycle after it
  int ddat_refresh_run = 0;

  // Swaps a few of each core's hot lines for new ones now and then, so
  // misses keep coming
  task automatic ddat_refresh(int fresh_per_core);
    int run;
    ddat_refresh_run++;
    run = ddat_refresh_run;
    fork
      while (ddat_refresh_run == run) begin
        longint fresh[$];
        wait_cycles(400);
        if (ddat_refresh_run != run) break;
        for (int c = 0; c < CORES; c++) begin
          ddat_lines(c, $urandom_range(`HYL_NUM_SLICES - 1), fresh_per_core, fresh);
          for (int k = 0; k < fresh_per_core; k++)
            l2_hot[c][$urandom_range(l2_hot[c].size() - 1)] = fresh[k];
        end
      end
    join_none
  endtask

  task automatic ddat_mixed_traffic(longint own[CORES][$], longint shared[$]);
    longint fresh[$];
    longint io_lines[$];
    for (int c = 0; c < CORES; c++) begin
      l2_hot[c] = own[c];
      foreach (shared[k]) l2_hot[c].push_back(shared[k]);
      ddat_spread(c, 2, fresh);
      foreach (fresh[k]) l2_hot[c].push_back(fresh[k]);
      for (int k = 0; k < 6; k++) io_lines.push_back(own[c][k]);
      l2_cfg[c].load_weight  = 80;
      l2_cfg[c].store_weight = 10;
      l2_cfg[c].evict_weight = 10;
      l2_cfg[c].load_after   = ($urandom_range(1) == 0) ? AFTER_DROP : AFTER_KEEP;
      l2_cfg[c].issue_pct    = 30 + $urandom_range(50);
    end
    foreach (shared[k]) io_lines.push_back(shared[k]);
    ddat_spread(0, 2, fresh);
    foreach (fresh[k]) io_lines.push_back(fresh[k]);
    u_io.hot         = io_lines;
    u_io.write_pct   = 0;
    u_io.issue_pct   = 20;
    u_io.id_count    = 4;
    u_io.rready_pct  = 70;
    u_io.refused_pct = 0;
    random_traffic(1'b1);
    u_io.random_on = 1'b1;
    ddat_refresh(4);
  endtask

  task automatic ddat_mixed_stop();
    ddat_refresh_run++;
    random_traffic(1'b0);
    u_io.random_on = 1'b0;
  endtask

  function automatic bit ddat_beat0_on_port();
    for (int c = 0; c < CORES; c++) begin
      if (core_ddat_valid[c] && !core_ddat_flit[c*`HYL_DDAT_W+`HYL_DDAT_BEAT]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic t_ddat_mixed();
    longint own[CORES][$];
    longint shared[$];
    longint lines[$];
    longint first_io;
    longint first_reads;
    longint io_valid_cycle;
    longint accepted_ar;
    int     waited;
    set_memory(0, 10, 200, 60, 0, 0);
    // Core 0 keeps a deep buffer for the closing sweep
    for (int c = 0; c < CORES; c++) begin
      ddat_buffers(c, (c == 0) ? 48 : 8 + 8 * $urandom_range(5));
      l2_cfg[c].delay_max  = $urandom_range(8);
      l2_cfg[c].credit_pct = 30 + $urandom_range(70);
    end
    start_test();
    for (int c = 0; c < CORES; c++) begin
      ddat_spread(c, 3, lines);
      own[c] = lines;
      ddat_preload(c, lines);
    end
    ddat_spread(0, 1, shared);
    wait_idle();
    first_reads = memory_reads();
    ddat_mixed_traffic(own, shared);
    wait_cycles(traffic_cycles / 2 + $urandom_range(500));

    // Reset right after a beat 0, so that its beat 1 is cut off
    waited = 0;
    while (!ddat_beat0_on_port() && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 1000) tb_error("no beat 0 on any core port in 1,000 cycles before the reset");
    if (memory_reads() == first_reads) tb_error("the traffic before the reset made no memory read");
    if (u_io.line_reads == 0) tb_error("no I/O line read before the reset");
    $display("reset in cycle %0d, right after a beat 0", cycle + 1);
    rst <= 1'b1;
    ddat_mixed_stop();
    for (int c = 0; c < CORES; c++) l2_ops[c].delete();
    ref_running = 1'b0;
    repeat (3) @(posedge clk);
    hyl_ref_init(INCLUSIVE, tb_seed + 1, watchdog_bound());
    hyl_ref_io_watch();
    all_lines.delete();
    line_known.delete();
    u_io.touched.delete();

    // A request of every core and an I/O read wait from the first cycle after reset
    for (int c = 0; c < CORES; c++) begin
      ddat_spread(c, 4, lines);
      own[c] = lines;
      push(c, make_op(OP_LOAD, lines[0], AFTER_DROP));
    end
    ddat_spread(1, 1, shared);
    u_io.keep_in_reset = 1'b1;
    u_io.read(0, addr_of(shared[0]), 1, 5);
    @(posedge clk);
    rst <= 1'b0;
    ref_running = 1'b1;
    @(posedge clk);
    u_io.keep_in_reset = 1'b0;
    @(posedge clk);
    io_valid_cycle = cycle;
    if (!io_arvalid) tb_error("ARVALID low in the first cycle after reset");
    accepted_ar = -1;
    while (accepted_ar < 0 && cycle - io_valid_cycle < 4 * INIT_CYCLES + 1000) begin
      if (io_arvalid && io_arready) accepted_ar = cycle;
      @(posedge clk);
    end
    if (accepted_ar < 0) tb_error("the I/O read waiting since reset was never accepted");
    else if (accepted_ar - reset_release < INIT_CYCLES)
      tb_error($sformatf("I/O read accepted %0d cycles after reset, inside the %0d-cycle initialization",
                         accepted_ar - reset_release, INIT_CYCLES));
    wait_init();
    wait_idle(4 * longint'(watchdog_bound()));
    for (int c = 0; c < CORES; c++) begin
      if (l2_stat[c].first_request_cycle != l2_stat[c].first_credit_cycle + 1)
        tb_error($sformatf("core %0d: first credit in cycle %0d, first request in cycle %0d", c,
                           l2_stat[c].first_credit_cycle, l2_stat[c].first_request_cycle));
    end

    // The credit counters restarted from zero with the block
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max  = 0;
      l2_cfg[c].credit_pct = 100;
      ddat_preload(c, own[c][0:l2_cfg[c].ddat_depth/2]);
    end
    wait_idle(4 * longint'(watchdog_bound()));
    for (int c = 0; c < CORES; c++) ddat_credit_check(c, own[c], "after the reset");

    // Traffic again, then the sweep
    for (int c = 0; c < CORES; c++) begin
      l2_cfg[c].delay_max  = $urandom_range(8);
      l2_cfg[c].credit_pct = 30 + $urandom_range(70);
    end
    first_io = u_io.line_reads;
    ddat_mixed_traffic(own, shared);
    wait_cycles(traffic_cycles / 2);
    ddat_mixed_stop();
    wait_idle(4 * longint'(watchdog_bound()));
    if (u_io.line_reads == first_io) tb_error("no I/O line read after the reset");
    u_io.print_stats();
    print_stats();
    final_sweep();
  endtask

  // Unloaded hits from every core to every slice, then hits at half of the
  // port bandwidth, with the first-beat latency seen at the ports
  task automatic t_ddat_latency();
    longint lines[$];
    longint own[CORES][$];
    longint window;
    longint worst;
    longint beats;
    longint sorted[$];
    real    mean;
    real    load_pct;
    window = 3000;
    void'($value$plusargs("window=%d", window));
    for (int c = 0; c < CORES; c++) ddat_buffers(c, 48);
    start_test();
    for (int c = 0; c < CORES; c++) begin
      ddat_spread(c, 8, lines);
      own[c] = lines;
      l2_hot[c] = lines;
      ddat_preload(c, lines);
    end
    wait_idle();

    // One hit at a time, two per slice and core
    ddat_counts_clear();
    ddat_counting = 1'b1;
    worst = 0;
    for (int c = 0; c < CORES; c++) begin
      for (int k = 0; k < 16; k++) begin
        push(c, make_op(OP_LOAD, own[c][k], AFTER_DROP));
        wait_idle();
        if (l2_stat[c].last_latency > worst) worst = l2_stat[c].last_latency;
      end
    end
    ddat_counting = 1'b0;
    if (ddat_latency_max != worst || ddat_latencies.size() != 16 * CORES)
      tb_error($sformatf("port monitor saw %0d hits, worst %0d cycles, the cores %0d cycles",
                         ddat_latencies.size(), ddat_latency_max, worst));
    $display("MEASURE ddat_hit_latency_cycles=%0d", worst);
    if (worst > HIT_LATENCY_TARGET)
      tb_error($sformatf("read hit latency %0d cycles, target %0d", worst, HIT_LATENCY_TARGET));

    // A request every four cycles on average from every core, so one beat in two
    for (int c = 0; c < CORES; c++) ddat_hit_traffic(c, 25);
    random_traffic(1'b1);
    wait_cycles(300);
    ddat_window(window);
    random_traffic(1'b0);
    wait_idle(4 * longint'(watchdog_bound()));
    print_stats();

    beats = 0;
    foreach (ddat_port_beats[c]) beats += ddat_port_beats[c];
    load_pct = 100.0 * real'(beats) / real'(CORES * window);
    sorted = ddat_latencies;
    if (sorted.size() == 0) begin
      tb_error("no hit completed in the loaded window");
      return;
    end
    sorted.sort();
    mean = real'(ddat_latency_sum) / real'(sorted.size());
    $display("loaded hits: %0d, median %0d cycles, 99th percentile %0d cycles", sorted.size(),
             sorted[sorted.size()/2], sorted[(sorted.size()*99)/100]);
    $display("MEASURE ddat_loaded_port_pct=%0.1f", load_pct);
    $display("MEASURE ddat_loaded_latency_mean=%0.1f", mean);
    $display("MEASURE ddat_loaded_latency_max=%0d", ddat_latency_max);
  endtask
