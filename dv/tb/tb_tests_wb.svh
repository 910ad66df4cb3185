// Writeback buffer tests, included inside tb_top

  function automatic longint port_writes(int port);
    return (port == 0) ? g_mem[0].u_mem.write_count : g_mem[1].u_mem.write_count;
  endfunction

  function automatic longint all_grants();
    longint total;
    total = 0;
    for (int c = 0; c < CORES; c++) total += l2_stat[c].grants;
    return total;
  endfunction

  // Victims held by cores: fill every way that a victim can come from (LLC
  // ways, or filter ways in the non-inclusive build) of two sets, E or M, then
  // miss on them. Lines of active misses are locked, so every victim is an old
  // line. An E holder answers without data and its reservation must be
  // returned then, an M holder's data must reach memory, and in both cases
  // every requester must get its data within the bound.
  task automatic held_victims(int slice, int first_set, bit modified, longint bound);
    localparam int MISSES = 24;
    longint held[$];
    longint lines[$];
    longint fresh[$];
    longint grants_before;
    longint writes_before;
    longint writes_at_bound;
    longint start;
    longint last;
    longint count;
    int     port;
    string  what;
    port = slice / `HYL_SLICES_PER_PORT;
    what = modified ? "M-held" : "E-held";
    for (int k = 0; k < 2; k++) begin
      int set;
      set = (first_set + k) % (1 << `HYL_SET_W);
      set_lines(slice, set, INCLUSIVE ? WAYS : 12, held);
      foreach (held[i]) push((i + k) % CORES, make_op(modified ? OP_STORE : OP_LOAD, held[i]));
      set_lines(slice, set, MISSES / 2, lines);
      foreach (lines[i]) fresh.push_back(lines[i]);
    end
    wait_idle();

    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_compacks = 1'b1;
    grants_before = all_grants();
    writes_before = port_writes(port);
    start = cycle;
    foreach (fresh[i]) push((i + 3) % CORES, make_op(OP_LOAD, fresh[i]));
    last = -1;
    writes_at_bound = -1;
    while (cycle - start < 4 * bound) begin
      @(posedge clk);
      if (all_grants() - grants_before >= MISSES && last < 0) last = cycle - start;
      if (cycle - start == bound) writes_at_bound = port_writes(port) - writes_before;
    end
    count = all_grants() - grants_before;
    $display("slice %0d: %0d of %0d misses with %s victims granted, the last %0d cycles after the first, bound %0d, %0d victims written by then",
             slice, count, MISSES, what, last, bound, writes_at_bound);
    if (count != MISSES || last < 0 || last > bound)
      tb_error($sformatf("%0d of %0d misses with %s victims granted within %0d cycles while CompAcks were held (last at %0d)",
                         count, MISSES, what, bound, last));
    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_compacks = 1'b0;
    wait_idle();
    if (port_writes(port) - writes_before != writes_at_bound)
      tb_error($sformatf("%0d %s victims written within %0d cycles, %0d in all", writes_at_bound,
                         what, bound, port_writes(port) - writes_before));
    if (modified && writes_at_bound == 0) tb_error("no M-held victim was written to memory");
  endtask

  // Back-to-back misses of one slice whose victims need a writeback buffer
  // entry, while every requester holds its CompAck. An entry waits only for
  // the victim's holders, its data and the memory port, never for a CompAck,
  // so with WB_ENTRIES entries the misses go through in rounds of that many,
  // each allowed one memory latency, two core answers and 64 cycles of
  // pipeline. The CompAcks are held four times that long, well inside the
  // specification's retirement bound. Dirty LLC victims come first, then
  // victims held E and victims held M by cores.
  task automatic t_wb_buffer_release();
    localparam int VICTIMS = 24;
    localparam int WB_ENTRIES = `HYL_WB_ENTRIES;
    localparam int MEMORY_LATENCY = 100;
    localparam int CORE_ANSWER = 32;
    longint victims[$];
    longint fresh[$];
    int     slice;
    int     port;
    int     first_set;
    longint bound;
    longint writes_before;
    longint start;
    longint last;
    longint count;

    set_memory(MEMORY_LATENCY, MEMORY_LATENCY, MEMORY_LATENCY, 100, 0, 0);
    start_test();
    slice     = $urandom_range(7);
    port      = slice / `HYL_SLICES_PER_PORT;
    first_set = $urandom_range((1 << `HYL_SET_W) - 1);
    bound     = longint'((VICTIMS + WB_ENTRIES - 1) / WB_ENTRIES) *
        (MEMORY_LATENCY + 2 * CORE_ANSWER + 64) + 64;

    // Dirty victims: one dirty line in way 0 of each set, the only way class 0 may fill
    apb_write(REG_COS_MASK, 32'h0001);
    region++;
    for (int i = 0; i < VICTIMS; i++) begin
      int set;
      set = (first_set + i) % (1 << `HYL_SET_W);
      victims.push_back(make_line(slice, set, (longint'(region) << 14) | i));
      fresh.push_back(make_line(slice, set, (longint'(region) << 14) | (i + 256)));
      remember(victims[i]);
      remember(fresh[i]);
      push(i % CORES, make_op(OP_STORE, victims[i], AFTER_EVICT));
    end
    wait_idle();

    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_compacks = 1'b1;
    writes_before = port_writes(port);
    start = cycle;
    foreach (fresh[i]) push(i % CORES, make_op(OP_LOAD, fresh[i]));
    last = -1;
    while (cycle - start < 4 * bound) begin
      @(posedge clk);
      if (port_writes(port) - writes_before >= VICTIMS && last < 0) last = cycle - start;
    end
    count = port_writes(port) - writes_before;
    $display("slice %0d: %0d of %0d dirty victims written, the last %0d cycles after the first miss, bound %0d",
             slice, count, VICTIMS, last, bound);
    if (count != VICTIMS || last < 0 || last > bound)
      tb_error($sformatf("%0d of %0d dirty victims written within %0d cycles while CompAcks were held (last at %0d)",
                         count, VICTIMS, bound, last));
    for (int c = 0; c < CORES; c++) l2_cfg[c].hold_compacks = 1'b0;
    wait_idle();
    if (port_writes(port) - writes_before != VICTIMS)
      tb_error($sformatf("%0d memory writes for %0d dirty victims",
                         port_writes(port) - writes_before, VICTIMS));
    apb_write(REG_COS_MASK, 32'hFFFF);

    held_victims(slice, (first_set + 512) % (1 << `HYL_SET_W), 1'b0, bound);
    held_victims(slice, (first_set + 768) % (1 << `HYL_SET_W), 1'b1, bound);
    print_stats();
    final_sweep();
  endtask
